module irz_spmv_unit_idx_req #(
    parameter irz_pkg::irz_cfg_t Cfg = irz_pkg::IrzDefaultCfg,
    localparam int unsigned NumCtx = Cfg.SpmvCtxPerUnit,
    localparam int unsigned CtxW = $clog2(NumCtx),
    localparam int unsigned LookW = $clog2(2 * Cfg.Lookahead)
) (
    input  logic                                                clk_i,
    input  logic                                                rst_ni,
    input  logic                                                clear_i,
    /* verilator lint_off UNUSEDSIGNAL */
    input  irz_pkg::irz_cmd_t                                   cmd_i,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic                                                busy_o,
    // row opening and live rows
    input  logic                                                open_valid_i,
    input  logic                       [              CtxW-1:0] open_ctx_i,
    input  logic                       [  irz_pkg::BlkIdxW-1:0] open_first_i,
    input  logic                       [  irz_pkg::BlkIdxW-1:0] open_count_i,
    input  logic                       [            NumCtx-1:0] active_i,
    // lookahead and beat queue room
    input  logic                       [               LookW:0] look_free_i         [NumCtx],
    input  logic                                                beat_room_i,
    output logic                                                reserve_valid_o,
    output logic                       [              CtxW-1:0] reserve_ctx_o,
    output logic                       [irz_pkg::IdxCountW-1:0] reserve_count_o,
    output logic                                                beat_reserve_valid_o,
    output logic                       [                   2:0] beat_reserve_beats_o,
    // requests to the fetcher
    output logic                                                idx_req_valid_o,
    input  logic                                                idx_req_ready_i,
    output irz_pkg::irz_spmv_idx_req_t                          idx_req_o
);

  import irz_pkg::*;

  logic              [  BlkIdxW-1:0] idx_left_q        [NumCtx];
  logic              [   NumCtx-1:0] idx_started_q;
  axi_addr_t                         idx_addr_q        [NumCtx];
  logic              [  BlkIdxW-1:0] next_left;
  axi_addr_t                         next_addr;
  logic              [   NumCtx-1:0] idx_want;
  logic              [IdxCountW-1:0] idx_take          [NumCtx];
  logic              [   NumCtx-1:0] idx_urgent;
  logic              [   NumCtx-1:0] idx_arb_req;
  logic              [   NumCtx-1:0] idx_grant;
  logic              [     CtxW-1:0] idx_grant_ctx;
  logic                              idx_pick;
  logic                              idx_req_valid_q;
  irz_spmv_idx_req_t                 idx_req_q;
  logic                              idx_beats_valid_q;
  logic              [  IdxPosW-1:0] idx_first_pos;
  logic              [          1:0] idx_len;

  // requests end at the granule, the row end or the free lookahead
  always_comb begin
    for (int c = 0; c < NumCtx; c++) begin
      logic [IdxCountW-1:0] to_granule;
      logic [IdxCountW-1:0] take;
      logic                 short_row;
      to_granule = IdxCountW'(64) - IdxCountW'(idx_addr_q[c][7:2]);
      short_row = (idx_left_q[c][BlkIdxW-1:IdxCountW] == '0) &&
          (idx_left_q[c][IdxCountW-1:0] < to_granule);
      take = short_row ? idx_left_q[c][IdxCountW-1:0] : to_granule;
      if (take > IdxCountW'(Cfg.Lookahead)) begin
        take = IdxCountW'(Cfg.Lookahead);
      end
      idx_take[c] = take;
      idx_want[c] = active_i[c] && (idx_left_q[c] != '0) && ((LookW + 1)'(take) <= look_free_i[c]);
      idx_urgent[c] = idx_want[c] &&
          (look_free_i[c] > (LookW + 1)'(2 * Cfg.Lookahead - Cfg.Lookahead / 2));
    end
  end

  // a context with fewer than half a request of indices queued, as at a row start, goes first
  assign idx_arb_req = (|idx_urgent) ? idx_urgent : idx_want;

  irz_rr_arb #(
      .N(NumCtx)
  ) u_idx_arb (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .req_i      (idx_arb_req),
      .grant_o    (idx_grant),
      .grant_idx_o(idx_grant_ctx),
      .advance_i  (idx_pick)
  );

  assign idx_pick = (|idx_want) && beat_room_i && (!idx_req_valid_q || idx_req_ready_i) && !clear_i;
  assign idx_first_pos = idx_addr_q[idx_grant_ctx][5:2];
  assign idx_len = 2'((IdxCountW'(idx_first_pos) + idx_take[idx_grant_ctx] - 1'b1) >> 4);

  // index position of every context, advanced once for the picked one
  assign next_left = idx_left_q[idx_grant_ctx] - BlkIdxW'(idx_take[idx_grant_ctx]);
  assign next_addr = idx_addr_q[idx_grant_ctx] + {55'd0, idx_take[idx_grant_ctx], 2'd0};

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      idx_started_q <= '0;
      for (int c = 0; c < NumCtx; c++) begin
        idx_left_q[c] <= '0;
        idx_addr_q[c] <= '0;
      end
    end else begin
      for (int c = 0; c < NumCtx; c++) begin
        if (open_valid_i && (open_ctx_i == CtxW'(c))) begin
          idx_started_q[c] <= 1'b0;
          idx_left_q[c] <= open_count_i;
          idx_addr_q[c] <= cmd_i.desc.a_colidx + {29'd0, open_first_i, 2'd0};
        end else if (idx_pick && idx_grant[c]) begin
          idx_started_q[c] <= 1'b1;
          idx_left_q[c] <= next_left;
          idx_addr_q[c] <= next_addr;
        end
      end
    end
  end

  // the beat reservation is counted one cycle after the pick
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
          row_start: !idx_started_q[idx_grant_ctx]
      };
    end else if (idx_req_ready_i) begin
      idx_req_valid_q <= 1'b0;
    end
  end

  assign reserve_valid_o = idx_pick;
  assign reserve_ctx_o = idx_grant_ctx;
  assign reserve_count_o = idx_take[idx_grant_ctx];
  assign beat_reserve_valid_o = idx_beats_valid_q;
  assign beat_reserve_beats_o = 3'(idx_req_q.len) + 3'd1;
  assign idx_req_valid_o = idx_req_valid_q;
  assign idx_req_o = idx_req_q;
  assign busy_o = idx_req_valid_q;

`ifndef SYNTHESIS
  property p_req_hold;
    @(posedge clk_i) disable iff (!rst_ni || clear_i)
    idx_req_valid_o && !idx_req_ready_i |=> idx_req_valid_o && $stable(
        idx_req_o
    );
  endproperty
  assert property (p_req_hold);

  property p_reserve_fits;
    @(posedge clk_i) disable iff (!rst_ni || clear_i)
    reserve_valid_o |-> beat_room_i && ((LookW + 1)'(reserve_count_o) <= look_free_i[reserve_ctx_o]);
  endproperty
  assert property (p_reserve_fits);

  property p_reserve_nonempty;
    @(posedge clk_i) disable iff (!rst_ni || clear_i) reserve_valid_o |-> reserve_count_o != '0;
  endproperty
  assert property (p_reserve_nonempty);
`endif

endmodule
