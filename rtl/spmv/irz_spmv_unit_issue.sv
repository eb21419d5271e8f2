module irz_spmv_unit_issue #(
    parameter irz_pkg::irz_cfg_t Cfg = irz_pkg::IrzDefaultCfg,
    localparam int unsigned NumCtx = Cfg.SpmvCtxPerUnit,
    localparam int unsigned CtxW = $clog2(NumCtx),
    localparam int unsigned StageW = $clog2(Cfg.StageBlocksPerCtx),
    localparam int unsigned RelBeatW = 34
) (
    input  logic                                      clk_i,
    input  logic                                      rst_ni,
    input  logic                                      clear_i,
    input  irz_pkg::irz_dtype_e                       dtype_i,
    output logic                                      busy_o,
    // picked context
    input  logic                                      pick_valid_i,
    output logic                                      pick_ready_o,
    input  logic                    [       CtxW-1:0] pick_ctx_i,
    input  logic                    [     StageW-1:0] pick_word_i,
    input  logic                    [            1:0] pick_sub_i,
    input  logic                    [            5:0] pick_xoff_i,
    input  logic                    [            3:0] pick_kmask_i,
    input  logic                    [            3:0] pick_rmask_i,
    input  logic                                      pick_first_i,
    input  logic                    [   RelBeatW-1:0] pick_free_to_i,
    // staging words
    output logic                                      free_valid_o,
    output logic                    [       CtxW-1:0] free_ctx_o,
    output logic                    [   RelBeatW-1:0] free_to_o,
    output logic                                      stage_read_o,
    output logic                    [CtxW+StageW-1:0] stage_addr_o,
    input  irz_pkg::axi_data_t                        stage_data_i,
    // head x blocks
    output logic                                      xbuf_read_o,
    output logic                    [       CtxW-1:0] xbuf_ctx_o,
    input  logic                    [      2*128-1:0] xbuf_data_i,
    // block unit
    output logic                                      spmv_valid_o,
    input  logic                                      spmv_ready_i,
    output irz_pkg::irz_spmv_prod_t                   spmv_prod_o,
    // products taken by the block unit
    output logic                                      sent_valid_o,
    output logic                    [       CtxW-1:0] sent_ctx_o,
    output logic                                      sent_first_o
);

  import irz_pkg::*;

  localparam int unsigned OutDepth = 3;

  typedef struct packed {
    irz_spmv_prod_t prod;
    logic           first;
  } out_t;

  typedef struct packed {
    logic [CtxW-1:0]     ctx;
    logic [StageW-1:0]   word;
    logic [1:0]          sub;
    logic [5:0]          xoff;
    logic [3:0]          kmask;
    logic [3:0]          rmask;
    logic                first;
    logic [RelBeatW-1:0] free_to;
  } issue_t;

  logic                               fp64;
  logic                               issue_pick;
  logic                               i1_valid_q;
  logic                               i1_phase2_q;
  issue_t                             i1_q;
  logic                               i1_fire;
  logic                               i1_done;
  logic                               credit_ok;
  logic      [                   1:0] pend_q;
  logic                               p1_valid_q;
  logic                               p1_phase2_q;
  /* verilator lint_off UNUSEDSIGNAL */
  issue_t                             p1_q;
  /* verilator lint_on UNUSEDSIGNAL */
  axi_data_t                          word0_q;
  logic      [             2*128-1:0] x_q;
  out_t                               out_in;
  logic                               out_push;
  logic                               out_valid;
  logic                               out_in_ready;
  out_t                               out_head;
  logic      [$clog2(OutDepth+1)-1:0] out_count;

  assign fp64 = (dtype_i == TypeFp64);

  // x and staging reads of the picked block
  assign credit_ok = (32'(out_count) + 32'(pend_q)) < OutDepth;
  assign i1_fire = i1_valid_q && !i1_phase2_q && credit_ok;
  assign i1_done = (i1_fire && !fp64) || i1_phase2_q;
  assign pick_ready_o = !i1_valid_q || i1_done;
  assign issue_pick = pick_valid_i && pick_ready_o;

  assign xbuf_read_o = i1_fire;
  assign xbuf_ctx_o = i1_q.ctx;

  assign stage_read_o = i1_fire || i1_phase2_q;
  assign stage_addr_o = {i1_q.ctx, i1_phase2_q ? i1_q.word + 1'b1 : i1_q.word};

  assign free_valid_o = i1_done;
  assign free_ctx_o = i1_q.ctx;
  assign free_to_o = i1_q.free_to;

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
        i1_valid_q <= 1'b1;
        i1_q <= '{
            ctx: pick_ctx_i,
            word: pick_word_i,
            sub: pick_sub_i,
            xoff: pick_xoff_i,
            kmask: pick_kmask_i,
            rmask: pick_rmask_i,
            first: pick_first_i,
            free_to: pick_free_to_i
        };
      end else if (i1_done) begin
        i1_valid_q <= 1'b0;
      end
      i1_phase2_q <= i1_fire && fp64;

      p1_valid_q  <= stage_read_o;
      p1_phase2_q <= i1_phase2_q;
      if (stage_read_o) begin
        p1_q <= i1_q;
      end
      pend_q <= pend_q + 2'(i1_fire) - 2'(out_push);
    end
  end

  // product assembly
  always_ff @(posedge clk_i) begin
    if (p1_valid_q && !p1_phase2_q) begin
      word0_q <= stage_data_i;
      x_q <= xbuf_data_i;
    end
  end

  always_comb begin
    logic [2*128-1:0] x;
    logic [AxiDataW-1:0] w0;
    x = p1_phase2_q ? x_q : xbuf_data_i;
    w0 = p1_phase2_q ? word0_q : stage_data_i;
    out_in = '0;
    out_in.first = p1_q.first;
    out_in.prod.kmask = p1_q.kmask;
    out_in.prod.rmask = p1_q.rmask;
    out_in.prod.ctx = SpmvUnitCtxW'(p1_q.ctx);
    case (dtype_i)
      TypeFp64: begin
        out_in.prod.a = {stage_data_i, word0_q};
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

  assign sent_valid_o = out_valid && spmv_ready_i;
  assign sent_ctx_o = CtxW'(out_head.prod.ctx);
  assign sent_first_o = out_head.first;

  assign busy_o = i1_valid_q || p1_valid_q || out_valid;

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

  property p_pick_taken;
    @(posedge clk_i) disable iff (!rst_ni || clear_i)
    pick_valid_i && pick_ready_o |=> i1_valid_q && (i1_q.ctx == $past(
        pick_ctx_i
    ));
  endproperty
  assert property (p_pick_taken);

  property p_out_credit;
    @(posedge clk_i) disable iff (!rst_ni || clear_i) (32'(out_count) + 32'(pend_q)) <= OutDepth;
  endproperty
  assert property (p_out_credit);
`endif

endmodule
