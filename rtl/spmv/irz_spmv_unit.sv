module irz_spmv_unit #(
    parameter irz_pkg::irz_cfg_t Cfg = irz_pkg::IrzDefaultCfg,
    localparam int unsigned NumCtx = Cfg.SpmvCtxPerUnit,
    localparam int unsigned CtxW = $clog2(NumCtx),
    localparam int unsigned SlotW = $clog2(Cfg.GatherLines)
) (
    input  logic                                               clk_i,
    input  logic                                               rst_ni,
    input  logic                                               clear_i,
    input  irz_pkg::irz_cmd_t                                  cmd_i,
    output logic                                               busy_o,
    output logic                        [          NumCtx-1:0] ctx_free_o,
    // row assignment
    input  logic                                               assign_valid_i,
    input  logic                        [            CtxW-1:0] assign_ctx_i,
    input  irz_pkg::irz_spmv_row_t                             assign_row_i,
    // column index requests and beats
    output logic                                               idx_req_valid_o,
    input  logic                                               idx_req_ready_i,
    output irz_pkg::irz_spmv_idx_req_t                         idx_req_o,
    input  logic                                               idx_valid_i,
    output logic                                               idx_ready_o,
    input  irz_pkg::irz_spmv_idx_beat_t                        idx_i,
    // gather cache
    output logic                                               look_valid_o,
    output logic                        [                31:0] look_line_o,
    input  logic                                               look_grant_i,
    input  logic                        [           SlotW-1:0] look_slot_i,
    input  logic                        [ Cfg.GatherLines-1:0] filled_i,
    input  logic                                               fill_valid_i,
    input  logic                        [           SlotW-1:0] fill_slot_i,
    output logic                                               xrd_valid_o,
    output logic                        [           SlotW-1:0] xrd_slot_o,
    output logic                        [                 5:0] xrd_off_o,
    input  logic                                               xrd_grant_i,
    input  logic                        [           2*128-1:0] xrd_data_i,
    // A values
    output logic                                               a_req_valid_o,
    input  logic                                               a_req_ready_i,
    output irz_pkg::irz_rd_req_t                               a_req_o,
    input  logic                                               a_rsp_valid_i,
    output logic                                               a_rsp_ready_o,
    input  irz_pkg::irz_rd_rsp_t                               a_rsp_i,
    // block unit
    output logic                                               spmv_valid_o,
    input  logic                                               spmv_ready_i,
    output irz_pkg::irz_spmv_prod_t                            spmv_prod_o,
    output logic                        [irz_pkg::RawVecW-1:0] spmv_sum_o,
    input  logic                                               spmv_res_valid_i,
    input  irz_pkg::irz_spmv_sum_t                             spmv_res_i,
    // finished rows
    output logic                                               done_valid_o,
    input  logic                                               done_ready_i,
    output irz_pkg::irz_spmv_rowvec_t                          done_o
);

  import irz_pkg::*;

  localparam int unsigned StageWords = Cfg.StageBlocksPerCtx;
  localparam int unsigned StageW = $clog2(StageWords);
  localparam int unsigned LookW = $clog2(2 * Cfg.Lookahead);
  localparam int unsigned RelW = 40;
  localparam int unsigned RelBeatW = RelW - 6;
  localparam int unsigned OutDepth = 3;
  localparam int unsigned MaxSumDelay = Fp64MulStages;

  typedef struct packed {
    irz_spmv_prod_t prod;
    logic           first;
  } out_t;

  typedef struct packed {
    logic [CtxW-1:0]     ctx;
    logic [StageW-1:0]   word;
    logic [1:0]          sub;
    logic [SlotW-1:0]    slot;
    logic [5:0]          xoff;
    logic [3:0]          kmask;
    logic [3:0]          rmask;
    logic                first;
    logic [RelBeatW-1:0] free_to;
  } issue_t;

  irz_dtype_e                                 dtype;
  logic              [                   2:0] blk_shift;
  logic                                       fp64;
  logic              [                   3:0] kmask_edge;
  logic              [                   3:0] rmask_edge;

  // context table
  logic              [            NumCtx-1:0] valid_q;
  logic              [            NumCtx-1:0] finish_q;
  logic              [            NumCtx-1:0] inflight_q;
  logic              [            NumCtx-1:0] last_q;
  logic              [           BlkDimW-1:0] row_q             [     NumCtx];
  logic              [           BlkIdxW-1:0] count_q           [     NumCtx];
  logic              [           BlkIdxW-1:0] idx_next_q        [     NumCtx];
  axi_addr_t                                  idx_addr_q        [     NumCtx];
  logic              [           BlkIdxW-1:0] blk_q             [     NumCtx];
  logic              [              RelW-1:0] blk_off_q         [     NumCtx];
  logic              [          RelBeatW-1:0] total_q           [     NumCtx];

  // index requests
  logic              [            NumCtx-1:0] idx_want;
  logic              [         IdxCountW-1:0] idx_take          [     NumCtx];
  logic              [            NumCtx-1:0] idx_grant;
  logic              [              CtxW-1:0] idx_grant_ctx;
  logic                                       idx_pick;
  logic                                       idx_req_valid_q;
  irz_spmv_idx_req_t                          idx_req_q;
  logic              [               LookW:0] look_free         [     NumCtx];
  logic                                       idx_beat_room;
  logic                                       idx_beats_valid_q;
  logic              [           IdxPosW-1:0] idx_first_pos;
  logic              [                   1:0] idx_len;

  // heads and staging
  logic              [            NumCtx-1:0] head_ready;
  logic              [             SlotW-1:0] head_slot         [     NumCtx];
  logic              [                   5:0] head_off          [     NumCtx];
  logic              [            NumCtx-1:0] head_edge;
  logic              [          RelBeatW-1:0] arrived           [     NumCtx];
  logic                                       stage_read;
  logic              [       CtxW+StageW-1:0] stage_addr;
  axi_data_t                                  stage_data;
  logic                                       idx_busy;
  logic                                       stage_busy;
  logic                                       open_valid;
  axi_addr_t                                  open_addr;
  logic              [          RelBeatW-1:0] open_beats;
  logic              [              RelW-1:0] open_phase;

  // issue
  logic              [            NumCtx-1:0] ready;
  logic              [            NumCtx-1:0] sum_back;
  logic              [            NumCtx-1:0] issue_grant;
  logic              [              CtxW-1:0] issue_ctx;
  logic                                       issue_pick;
  logic                                       i1_valid_q;
  logic                                       i1_phase2_q;
  issue_t                                     i1_q;
  logic                                       i1_fire;
  logic                                       i1_done;
  logic                                       credit_ok;
  logic              [                   1:0] pend_q;
  logic                                       p1_valid_q;
  logic                                       p1_phase2_q;
  /* verilator lint_off UNUSEDSIGNAL */
  issue_t                                     p1_q;
  /* verilator lint_on UNUSEDSIGNAL */
  axi_data_t                                  word0_q;
  logic              [             2*128-1:0] x_q;
  out_t                                       out_in;
  logic                                       out_push;
  logic                                       out_valid;
  logic                                       out_in_ready;
  out_t                                       out_head;
  logic              [$clog2(OutDepth+1)-1:0] out_count;
  logic                                       handshake;

  // sums
  logic              [       MaxSumDelay-1:0] sd_valid_q;
  logic              [              CtxW-1:0] sd_ctx_q          [MaxSumDelay];
  logic              [       MaxSumDelay-1:0] sd_first_q;
  logic                                       sum_read;
  logic              [              CtxW-1:0] sum_read_ctx;
  logic                                       sum_first_q;
  logic              [           RawVecW-1:0] sum_rdata;
  logic              [              CtxW-1:0] res_ctx;
  logic                                       finish_row;

  // finished rows
  logic                                       done_in_ready;
  logic                                       done_valid;
  logic              [              CtxW-1:0] done_ctx;
  irz_spmv_rowvec_t                           done_row;
  /* verilator lint_off UNUSEDSIGNAL */
  logic              [  $clog2(NumCtx+1)-1:0] done_count;
  /* verilator lint_on UNUSEDSIGNAL */

  // command constants
  assign dtype = irz_dtype_e'(cmd_i.desc.dtype);
  assign blk_shift = 3'd4 + elem_shift_in(dtype);
  assign fp64 = (dtype == TypeFp64);
  assign kmask_edge = (cmd_i.desc.k[1:0] == 2'd0) ? 4'hF : ((4'd1 << cmd_i.desc.k[1:0]) - 4'd1);
  assign rmask_edge = (cmd_i.desc.m[1:0] == 2'd0) ? 4'hF : ((4'd1 << cmd_i.desc.m[1:0]) - 4'd1);

  // row opening
  assign open_valid = assign_valid_i && !clear_i;
  assign open_phase = RelW'(assign_row_i.first) << blk_shift;
  assign open_addr = cmd_i.desc.a_values + {24'd0, open_phase[RelW-1:6], 6'd0};
  assign open_beats = RelBeatW'(({34'd0, open_phase[5:0]} + (RelW'(assign_row_i.count) << blk_shift) -
                                 RelW'(1)) >> 6) + 1'b1;

  // index requests, up to the end of the granule and the free lookahead
  always_comb begin
    for (int c = 0; c < NumCtx; c++) begin
      logic [  BlkIdxW-1:0] left;
      logic [IdxCountW-1:0] to_granule;
      logic [IdxCountW-1:0] take;
      left = count_q[c] - idx_next_q[c];
      to_granule = IdxCountW'(64) - IdxCountW'(idx_addr_q[c][7:2]);
      take = (left < BlkIdxW'(to_granule)) ? IdxCountW'(left) : to_granule;
      if (take > IdxCountW'(Cfg.Lookahead)) begin
        take = IdxCountW'(Cfg.Lookahead);
      end
      idx_take[c] = take;
      idx_want[c] = valid_q[c] && !finish_q[c] && (left != '0) &&
          ((LookW + 1)'(take) <= look_free[c]);
    end
  end

  irz_rr_arb #(
      .N(NumCtx)
  ) u_idx_arb (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .req_i      (idx_want),
      .grant_o    (idx_grant),
      .grant_idx_o(idx_grant_ctx),
      .advance_i  (idx_pick)
  );

  assign idx_pick = (|idx_want) && idx_beat_room && (!idx_req_valid_q || idx_req_ready_i) &&
      !clear_i;
  assign idx_first_pos = idx_addr_q[idx_grant_ctx][5:2];
  assign idx_len = 2'((IdxCountW'(idx_first_pos) + idx_take[idx_grant_ctx] - 1'b1) >> 4);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      idx_beats_valid_q <= 1'b0;
    end else begin
      idx_beats_valid_q <= idx_pick;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      idx_req_valid_q <= 1'b0;
      idx_req_q <= '0;
    end else if (clear_i) begin
      idx_req_valid_q <= 1'b0;
    end else if (idx_pick) begin
      idx_req_valid_q <= 1'b1;
      idx_req_q <= '{
          ctx: SpmvCtxW'(idx_grant_ctx),
          addr: {idx_addr_q[idx_grant_ctx][AxiAddrW-1:6], 6'd0},
          len: idx_len,
          first_pos: idx_first_pos,
          count: idx_take[idx_grant_ctx],
          row_start: (idx_next_q[idx_grant_ctx] == '0)
      };
    end else if (idx_req_ready_i) begin
      idx_req_valid_q <= 1'b0;
    end
  end

  assign idx_req_valid_o = idx_req_valid_q;
  assign idx_req_o = idx_req_q;

  irz_spmv_idx_buf #(
      .Cfg(Cfg)
  ) u_idx_buf (
      .clk_i               (clk_i),
      .rst_ni              (rst_ni),
      .clear_i             (clear_i),
      .cmd_i               (cmd_i),
      .busy_o              (idx_busy),
      .reserve_valid_i     (idx_pick),
      .reserve_ctx_i       (idx_grant_ctx),
      .reserve_count_i     (idx_take[idx_grant_ctx]),
      .free_o              (look_free),
      .beat_reserve_valid_i(idx_beats_valid_q),
      .beat_reserve_beats_i(3'(idx_req_q.len) + 3'd1),
      .beat_room_o         (idx_beat_room),
      .beat_valid_i        (idx_valid_i),
      .beat_ready_o        (idx_ready_o),
      .beat_i              (idx_i),
      .look_valid_o        (look_valid_o),
      .look_line_o         (look_line_o),
      .look_grant_i        (look_grant_i),
      .look_slot_i         (look_slot_i),
      .filled_i            (filled_i),
      .fill_valid_i        (fill_valid_i),
      .fill_slot_i         (fill_slot_i),
      .head_ready_o        (head_ready),
      .head_slot_o         (head_slot),
      .head_off_o          (head_off),
      .head_edge_o         (head_edge),
      .head_pop_i          (issue_pick),
      .head_pop_ctx_i      (issue_ctx)
  );

  irz_spmv_stage #(
      .Cfg(Cfg)
  ) u_stage (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .clear_i       (clear_i),
      .busy_o        (stage_busy),
      .open_valid_i  (open_valid),
      .open_ctx_i    (assign_ctx_i),
      .open_addr_i   (open_addr),
      .open_beats_i  (open_beats),
      .active_i      (valid_q & ~finish_q),
      .arrived_o     (arrived),
      .free_valid_i  (i1_done),
      .free_ctx_i    (i1_q.ctx),
      .free_to_i     (i1_q.free_to),
      .read_i        (stage_read),
      .read_addr_i   (stage_addr),
      .read_data_o   (stage_data),
      .rd_req_valid_o(a_req_valid_o),
      .rd_req_ready_i(a_req_ready_i),
      .rd_req_o      (a_req_o),
      .rd_rsp_valid_i(a_rsp_valid_i),
      .rd_rsp_ready_o(a_rsp_ready_o),
      .rd_rsp_i      (a_rsp_i)
  );

  // A context may issue again in the cycle its sum returns, because its running sum is read
  // only after the multiply stages of the next product.
  always_comb begin
    for (int c = 0; c < NumCtx; c++) begin
      sum_back[c] = spmv_res_valid_i && (res_ctx == CtxW'(c)) && !last_q[c];
    end
  end

  // ready contexts
  always_comb begin
    for (int c = 0; c < NumCtx; c++) begin
      /* verilator lint_off UNUSEDSIGNAL */
      logic [RelW-1:0] end_byte;
      /* verilator lint_on UNUSEDSIGNAL */
      end_byte = blk_off_q[c] + (RelW'(1) << blk_shift) - RelW'(1);
      ready[c] = valid_q[c] && !finish_q[c] && (!inflight_q[c] || sum_back[c]) && head_ready[c] &&
          (arrived[c] > end_byte[RelW-1:6]);
    end
  end

  irz_rr_arb #(
      .N(NumCtx)
  ) u_issue_arb (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .req_i      (ready),
      .grant_o    (issue_grant),
      .grant_idx_o(issue_ctx),
      .advance_i  (issue_pick)
  );

  assign credit_ok = (32'(out_count) + 32'(pend_q)) < OutDepth;
  assign i1_fire = xrd_valid_o && xrd_grant_i;
  assign i1_done = (i1_fire && !fp64) || i1_phase2_q;
  assign issue_pick = (|ready) && (!i1_valid_q || i1_done) && !clear_i;

  assign xrd_valid_o = i1_valid_q && !i1_phase2_q && credit_ok;
  assign xrd_slot_o = i1_q.slot;
  assign xrd_off_o = i1_q.xoff;

  assign stage_read = i1_fire || i1_phase2_q;
  assign stage_addr = {i1_q.ctx, i1_phase2_q ? i1_q.word + 1'b1 : i1_q.word};

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      i1_valid_q <= 1'b0;
      i1_phase2_q <= 1'b0;
      i1_q <= '0;
      p1_valid_q <= 1'b0;
      p1_phase2_q <= 1'b0;
      p1_q <= '0;
      pend_q <= '0;
    end else if (clear_i) begin
      i1_valid_q <= 1'b0;
      i1_phase2_q <= 1'b0;
      p1_valid_q <= 1'b0;
      p1_phase2_q <= 1'b0;
      pend_q <= '0;
    end else begin
      if (issue_pick) begin
        /* verilator lint_off UNUSEDSIGNAL */
        logic [RelW-1:0] next_off;
        /* verilator lint_on UNUSEDSIGNAL */
        logic            last;
        next_off = blk_off_q[issue_ctx] + (RelW'(1) << blk_shift);
        last = (blk_q[issue_ctx] == count_q[issue_ctx] - 1'b1);
        i1_valid_q <= 1'b1;
        i1_q <= '{
            ctx: issue_ctx,
            word: StageW'(blk_off_q[issue_ctx] >> 6),
            sub: blk_off_q[issue_ctx][5:4],
            slot: head_slot[issue_ctx],
            xoff: head_off[issue_ctx],
            kmask: head_edge[issue_ctx] ? kmask_edge : 4'hF,
            rmask: (row_q[issue_ctx] == cmd_i.mb - 1'b1) ? rmask_edge : 4'hF,
            first: (blk_q[issue_ctx] == '0),
            free_to: last ? total_q[issue_ctx] : next_off[RelW-1:6]
        };
      end else if (i1_done) begin
        i1_valid_q <= 1'b0;
      end
      i1_phase2_q <= i1_fire && fp64;

      p1_valid_q  <= stage_read;
      p1_phase2_q <= i1_phase2_q;
      if (stage_read) begin
        p1_q <= i1_q;
      end
      pend_q <= pend_q + 2'(i1_fire) - 2'(out_push);
    end
  end

  // product assembly
  always_ff @(posedge clk_i) begin
    if (p1_valid_q && !p1_phase2_q) begin
      word0_q <= stage_data;
      x_q <= xrd_data_i;
    end
  end

  always_comb begin
    logic [2*128-1:0] x;
    logic [AxiDataW-1:0] w0;
    x = p1_phase2_q ? x_q : xrd_data_i;
    w0 = p1_phase2_q ? word0_q : stage_data;
    out_in = '0;
    out_in.first = p1_q.first;
    out_in.prod.kmask = p1_q.kmask;
    out_in.prod.rmask = p1_q.rmask;
    out_in.prod.ctx = 4'(p1_q.ctx);
    case (dtype)
      TypeFp64: begin
        out_in.prod.a = {stage_data, word0_q};
        out_in.prod.x = x;
      end
      TypeFp32: begin
        out_in.prod.a = RawBlockW'(w0);
        out_in.prod.x = RawVecW'(x[127:0]);
      end
      TypeBf16: begin
        out_in.prod.a = RawBlockW'(w0[256*p1_q.sub[1]+:256]);
        out_in.prod.x = RawVecW'(x[64*p1_q.xoff[3]+:64]);
      end
      default: begin
        out_in.prod.a = RawBlockW'(w0[128*p1_q.sub+:128]);
        out_in.prod.x = RawVecW'(x[32*p1_q.xoff[3:2]+:32]);
      end
    endcase
  end

  assign out_push = p1_valid_q && (!fp64 || p1_phase2_q);

  irz_fifo #(
      .T    (out_t),
      .Depth(OutDepth)
  ) u_out (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (clear_i),
      .in_valid_i (out_push),
      .in_ready_o (out_in_ready),
      .in_data_i  (out_in),
      .out_valid_o(out_valid),
      .out_ready_i(spmv_ready_i),
      .out_data_o (out_head),
      .count_o    (out_count)
  );

  assign spmv_valid_o = out_valid;
  assign spmv_prod_o = out_head.prod;
  assign handshake = out_valid && spmv_ready_i;

  // running sum, read so that it is presented SumDelay cycles after the handshake
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sd_valid_q  <= '0;
      sd_first_q  <= '0;
      sum_first_q <= 1'b0;
      for (int s = 0; s < MaxSumDelay; s++) begin
        sd_ctx_q[s] <= '0;
      end
    end else if (clear_i) begin
      sd_valid_q <= '0;
    end else begin
      sd_valid_q  <= {sd_valid_q[MaxSumDelay-2:0], handshake};
      sd_first_q  <= {sd_first_q[MaxSumDelay-2:0], out_head.first};
      sd_ctx_q[0] <= CtxW'(out_head.prod.ctx);
      for (int s = 1; s < MaxSumDelay; s++) begin
        sd_ctx_q[s] <= sd_ctx_q[s-1];
      end
      sum_first_q <= fp64 ? sd_first_q[Fp64MulStages-2] : sd_first_q[Fp32MulStages-2];
    end
  end

  assign sum_read = fp64 ? sd_valid_q[Fp64MulStages-2] : sd_valid_q[Fp32MulStages-2];
  assign sum_read_ctx = fp64 ? sd_ctx_q[Fp64MulStages-2] : sd_ctx_q[Fp32MulStages-2];
  assign res_ctx = CtxW'(spmv_res_i.ctx);

  irz_ram_1r1w #(
      .Width(RawVecW),
      .Depth(NumCtx)
  ) u_sums (
      .clk_i  (clk_i),
      .we_i   (spmv_res_valid_i && !clear_i),
      .waddr_i(res_ctx),
      .wdata_i(spmv_res_i.sum),
      .re_i   (sum_read),
      .raddr_i(sum_read_ctx),
      .rdata_o(sum_rdata)
  );

  assign spmv_sum_o = sum_first_q ? '0 : sum_rdata;

  // finished rows wait here until the scaling stage takes them
  assign finish_row = spmv_res_valid_i && last_q[res_ctx] && !clear_i;

  irz_fifo_ram #(
      .T    (logic [$bits(irz_spmv_rowvec_t)+CtxW-1:0]),
      .Depth(NumCtx)
  ) u_done (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (clear_i),
      .in_valid_i (finish_row),
      .in_ready_o (done_in_ready),
      .in_data_i  ({row_q[res_ctx], spmv_res_i.sum, res_ctx}),
      .out_valid_o(done_valid),
      .out_ready_i(done_ready_i),
      .out_data_o ({done_row, done_ctx}),
      .count_o    (done_count)
  );

  assign done_valid_o = done_valid;
  assign done_o = done_row;

  // context table
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q <= '0;
      finish_q <= '0;
      inflight_q <= '0;
      last_q <= '0;
      for (int c = 0; c < NumCtx; c++) begin
        row_q[c] <= '0;
        count_q[c] <= '0;
        idx_next_q[c] <= '0;
        idx_addr_q[c] <= '0;
        blk_q[c] <= '0;
        blk_off_q[c] <= '0;
        total_q[c] <= '0;
      end
    end else if (clear_i) begin
      valid_q <= '0;
      finish_q <= '0;
      inflight_q <= '0;
      last_q <= '0;
    end else begin
      for (int c = 0; c < NumCtx; c++) begin
        if (open_valid && (assign_ctx_i == CtxW'(c))) begin
          valid_q[c] <= 1'b1;
          finish_q[c] <= 1'b0;
          inflight_q[c] <= 1'b0;
          last_q[c] <= 1'b0;
          row_q[c] <= assign_row_i.row;
          count_q[c] <= assign_row_i.count;
          idx_next_q[c] <= '0;
          idx_addr_q[c] <= cmd_i.desc.a_colidx + {29'd0, assign_row_i.first, 2'd0};
          blk_q[c] <= '0;
          blk_off_q[c] <= {34'd0, open_phase[5:0]};
          total_q[c] <= open_beats;
        end else begin
          if (idx_pick && idx_grant[c]) begin
            idx_next_q[c] <= idx_next_q[c] + BlkIdxW'(idx_take[c]);
            idx_addr_q[c] <= idx_addr_q[c] + {55'd0, idx_take[c], 2'd0};
          end
          if (issue_pick && issue_grant[c]) begin
            inflight_q[c] <= 1'b1;
            last_q[c] <= (blk_q[c] == count_q[c] - 1'b1);
            blk_q[c] <= blk_q[c] + 1'b1;
            blk_off_q[c] <= blk_off_q[c] + (RelW'(1) << blk_shift);
          end else if (spmv_res_valid_i && (res_ctx == CtxW'(c))) begin
            inflight_q[c] <= 1'b0;
            if (last_q[c]) begin
              finish_q[c] <= 1'b1;
              last_q[c]   <= 1'b0;
            end
          end
          if (done_valid && done_ready_i && (done_ctx == CtxW'(c))) begin
            valid_q[c]  <= 1'b0;
            finish_q[c] <= 1'b0;
          end
        end
      end
    end
  end

  assign ctx_free_o = ~valid_q;
  assign busy_o = (|valid_q) || idx_busy || stage_busy || idx_req_valid_q || i1_valid_q ||
      p1_valid_q || out_valid || (|sd_valid_q) || done_valid;

`ifndef SYNTHESIS
  property p_prod_hold;
    @(posedge clk_i) disable iff (!rst_ni || clear_i)
    spmv_valid_o && !spmv_ready_i |=> spmv_valid_o && $stable(
        spmv_prod_o
    );
  endproperty
  assert property (p_prod_hold);

  property p_out_room;
    @(posedge clk_i) disable iff (!rst_ni || clear_i) out_push |-> out_in_ready;
  endproperty
  assert property (p_out_room);

  property p_done_room;
    @(posedge clk_i) disable iff (!rst_ni || clear_i) finish_row |-> done_in_ready;
  endproperty
  assert property (p_done_room);

  property p_res_expected;
    @(posedge clk_i) disable iff (!rst_ni || clear_i)
    spmv_res_valid_i |-> inflight_q[res_ctx] && valid_q[res_ctx];
  endproperty
  assert property (p_res_expected);

  property p_assign_free;
    @(posedge clk_i) disable iff (!rst_ni || clear_i) assign_valid_i |-> !valid_q[assign_ctx_i];
  endproperty
  assert property (p_assign_free);

  property p_assign_nonempty;
    @(posedge clk_i) disable iff (!rst_ni || clear_i) assign_valid_i |-> assign_row_i.count != '0;
  endproperty
  assert property (p_assign_nonempty);

  property p_one_product_per_ctx;
    @(posedge clk_i) disable iff (!rst_ni || clear_i)
    issue_pick |-> !inflight_q[issue_ctx] || sum_back[issue_ctx];
  endproperty
  assert property (p_one_product_per_ctx);
`endif

endmodule
