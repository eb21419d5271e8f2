module irz_meta_colidx #(
    parameter irz_pkg::irz_cfg_t Cfg = irz_pkg::IrzDefaultCfg
) (
    input  logic                        clk_i,
    input  logic                        rst_ni,
    input  logic                        start_i,
    /* verilator lint_off UNUSEDSIGNAL */
    input  irz_pkg::irz_cmd_t           cmd_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                        kill_i,
    output logic                        busy_o,
    output logic                        err_valid_o,
    output irz_pkg::irz_err_t           err_o,
    input  logic                        req_valid_i,
    output logic                        req_ready_o,
    input  irz_pkg::irz_spmv_idx_req_t  req_i,
    output logic                        rd_req_valid_o,
    input  logic                        rd_req_ready_i,
    output irz_pkg::irz_rd_req_t        rd_req_o,
    input  logic                        rd_rsp_valid_i,
    output logic                        rd_rsp_ready_o,
    input  irz_pkg::irz_rd_rsp_t        rd_rsp_i,
    output logic                        beat_valid_o,
    input  logic                        beat_ready_i,
    output irz_pkg::irz_spmv_idx_beat_t beat_o
);

  import irz_pkg::*;

  localparam int unsigned NumCtx = Cfg.NumUnits * Cfg.SpmvCtxPerUnit;
  localparam int unsigned CtxIdxW = $clog2(NumCtx);
  // two requests per id of the RdMetaIdx quota, so the tags never hold back the read engine
  localparam int unsigned TagDepth = 2 * Cfg.NumRdPorts * rd_quota(Cfg, int'(RdMetaIdx));

  typedef logic [IdxPerBeat-1:0][31:0] index_beat_t;

  typedef struct packed {
    logic [SpmvCtxW-1:0]  ctx;
    axi_addr_t            addr;
    logic [IdxPosW-1:0]   first_pos;
    logic [IdxCountW-1:0] count;
    logic                 row_start;
  } tag_t;

  typedef struct packed {
    logic [SpmvCtxW-1:0] ctx;
    index_beat_t         index;
    logic [IdxPosW-1:0]  lo;
    logic [IdxPosW-1:0]  hi;
    logic                row_start;
    axi_addr_t           addr;
  } check_t;

  logic                              halted_q;
  logic                              tag_in_ready;
  logic                              tag_valid;
  tag_t                              tag_head;
  /* verilator lint_off UNUSEDSIGNAL */
  logic     [$clog2(TagDepth+1)-1:0] tag_count;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                              tag_pop;
  logic     [                   1:0] beat_idx_q;
  logic     [         IdxCountW-1:0] done_q;
  logic     [           IdxPosW-1:0] beat_lo;
  logic     [         IdxCountW-1:0] beat_room;
  logic     [         IdxCountW-1:0] remaining;
  logic     [         IdxCountW-1:0] beat_take;
  logic                              rsp_fire;

  logic                              s1_valid_q;
  check_t                            s1_q;
  logic                              s1_move;
  logic     [                  31:0] prev_q       [NumCtx];
  logic     [        IdxPerBeat-1:0] s1_bad;
  logic                              s2_valid_q;
  /* verilator lint_off UNUSEDSIGNAL */
  check_t                            s2_q;
  /* verilator lint_on UNUSEDSIGNAL */
  logic     [        IdxPerBeat-1:0] s2_bad_q;
  logic                              s2_move;
  logic     [           IdxPosW-1:0] s2_first_bad;
  logic                              err_valid_q;
  irz_err_t                          err_q;

  // requests pass through while the tag queue has room, also after an error so none is withdrawn
  assign rd_req_valid_o = req_valid_i && tag_in_ready;
  assign req_ready_o = rd_req_ready_i && tag_in_ready;
  assign rd_req_o = '{addr: req_i.addr, len: req_i.len};

  irz_fifo_ram #(
      .T    (tag_t),
      .Depth(TagDepth)
  ) u_tags (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .flush_i(kill_i || start_i),
      .in_valid_i(req_valid_i && req_ready_o),
      .in_ready_o(tag_in_ready),
      .in_data_i(
      '{
          ctx: req_i.ctx,
          addr: req_i.addr,
          first_pos: req_i.first_pos,
          count: req_i.count,
          row_start: req_i.row_start
      }
      ),
      .out_valid_o(tag_valid),
      .out_ready_i(tag_pop),
      .out_data_o(tag_head),
      .count_o(tag_count)
  );

  // split a burst into beats
  assign beat_lo = (beat_idx_q == 2'd0) ? tag_head.first_pos : '0;
  assign beat_room = IdxCountW'(IdxPerBeat) - IdxCountW'(beat_lo);
  assign remaining = tag_head.count - done_q;
  assign beat_take = (remaining < beat_room) ? remaining : beat_room;
  assign rd_rsp_ready_o = kill_i || halted_q || !s1_valid_q || s1_move;
  assign rsp_fire = rd_rsp_valid_i && rd_rsp_ready_o && !kill_i && !halted_q;
  assign tag_pop = rsp_fire && rd_rsp_i.last;

  // index checks
  always_comb begin
    for (int i = 0; i < IdxPerBeat; i++) begin
      logic in_beat;
      logic above_prev;
      in_beat = (IdxPosW'(i) >= s1_q.lo) && (IdxPosW'(i) <= s1_q.hi);
      if (IdxPosW'(i) == s1_q.lo) begin
        above_prev = s1_q.row_start || (s1_q.index[i] > prev_q[CtxIdxW'(s1_q.ctx)]);
      end else begin
        above_prev = s1_q.index[i] > s1_q.index[(i+IdxPerBeat-1)%IdxPerBeat];
      end
      s1_bad[i] = in_beat && ((s1_q.index[i] >= 32'(cmd_i.kb)) || !above_prev);
    end
  end

  assign s2_move = s2_valid_q && ((|s2_bad_q) || beat_ready_i);
  assign s1_move = s1_valid_q && (!s2_valid_q || s2_move);

  always_comb begin
    s2_first_bad = '0;
    for (int i = IdxPerBeat - 1; i >= 0; i--) begin
      if (s2_bad_q[i]) begin
        s2_first_bad = IdxPosW'(i);
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      halted_q <= 1'b0;
      beat_idx_q <= '0;
      done_q <= '0;
      s1_valid_q <= 1'b0;
      s2_valid_q <= 1'b0;
      s2_bad_q <= '0;
      err_valid_q <= 1'b0;
      err_q <= '{code: StatusOk, addr: '0};
    end else if (kill_i || start_i) begin
      halted_q <= 1'b0;
      beat_idx_q <= '0;
      done_q <= '0;
      s1_valid_q <= 1'b0;
      s2_valid_q <= 1'b0;
      err_valid_q <= 1'b0;
    end else begin
      err_valid_q <= 1'b0;

      // a read error is reported by the read engine; checks stop until the kill
      if (rsp_fire && rd_rsp_i.err) begin
        halted_q <= 1'b1;
      end

      if (rsp_fire) begin
        beat_idx_q <= rd_rsp_i.last ? 2'd0 : beat_idx_q + 2'd1;
        done_q <= rd_rsp_i.last ? '0 : done_q + beat_take;
      end

      if (rsp_fire && !rd_rsp_i.err) begin
        s1_valid_q <= 1'b1;
      end else if (s1_move) begin
        s1_valid_q <= 1'b0;
      end

      if (s1_move) begin
        s2_valid_q <= 1'b1;
        s2_bad_q   <= s1_bad;
      end else if (s2_move) begin
        s2_valid_q <= 1'b0;
      end

      if (s2_move && (|s2_bad_q)) begin
        halted_q <= 1'b1;
        err_valid_q <= 1'b1;
        err_q <= '{code: StatusBadColidx, addr: s2_q.addr + {58'd0, s2_first_bad, 2'd0}};
      end
    end
  end

  // payload registers
  always_ff @(posedge clk_i) begin
    if (rsp_fire) begin
      s1_q <= '{
          ctx: tag_head.ctx,
          index: index_beat_t'(rd_rsp_i.data),
          lo: beat_lo,
          hi: IdxPosW'(beat_lo + IdxPosW'(beat_take - 1'b1)),
          row_start: tag_head.row_start && (beat_idx_q == 2'd0),
          addr: tag_head.addr + {56'd0, beat_idx_q, 6'd0}
      };
    end
    if (s1_move) begin
      s2_q <= s1_q;
      prev_q[CtxIdxW'(s1_q.ctx)] <= s1_q.index[s1_q.hi];
    end
  end

  assign beat_valid_o = s2_valid_q && !(|s2_bad_q) && !halted_q;
  assign beat_o = '{ctx: s2_q.ctx, index: s2_q.index, first_pos: s2_q.lo, last_pos: s2_q.hi};
  assign err_valid_o = err_valid_q;
  assign err_o = err_q;
  assign busy_o = halted_q || tag_valid || s1_valid_q || s2_valid_q || err_valid_q;

`ifndef SYNTHESIS
  property p_rd_req_hold;
    @(posedge clk_i) disable iff (!rst_ni || kill_i)
    rd_req_valid_o && !rd_req_ready_i |=> rd_req_valid_o && $stable(
        rd_req_o
    );
  endproperty
  assert property (p_rd_req_hold);

  property p_rsp_has_tag;
    @(posedge clk_i) disable iff (!rst_ni || kill_i) rsp_fire |-> tag_valid;
  endproperty
  assert property (p_rsp_has_tag);

  property p_beat_hold;
    @(posedge clk_i) disable iff (!rst_ni || kill_i)
    beat_valid_o && !beat_ready_i |=> beat_valid_o && $stable(
        beat_o
    );
  endproperty
  assert property (p_beat_hold);

  property p_take_positive;
    @(posedge clk_i) disable iff (!rst_ni || kill_i) rsp_fire |-> beat_take != '0;
  endproperty
  assert property (p_take_positive);

  property p_last_ends_tag;
    @(posedge clk_i) disable iff (!rst_ni || kill_i)
    rsp_fire && rd_rsp_i.last |-> beat_take == remaining;
  endproperty
  assert property (p_last_ends_tag);
`endif

endmodule
