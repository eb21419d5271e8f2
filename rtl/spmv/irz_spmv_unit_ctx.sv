module irz_spmv_unit_ctx #(
    parameter irz_pkg::irz_cfg_t Cfg = irz_pkg::IrzDefaultCfg,
    localparam int unsigned NumCtx = Cfg.SpmvCtxPerUnit,
    localparam int unsigned CtxW = $clog2(NumCtx),
    localparam int unsigned StageW = $clog2(Cfg.StageBlocksPerCtx),
    localparam int unsigned RelW = 40,
    localparam int unsigned RelBeatW = RelW - 6
) (
    input  logic                                          clk_i,
    input  logic                                          rst_ni,
    input  logic                                          clear_i,
    /* verilator lint_off UNUSEDSIGNAL */
    input  irz_pkg::irz_cmd_t                             cmd_i,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic                                          busy_o,
    output logic                   [          NumCtx-1:0] ctx_free_o,
    output logic                   [          NumCtx-1:0] active_o,
    // row assignment
    input  logic                                          assign_valid_i,
    input  logic                   [            CtxW-1:0] assign_ctx_i,
    input  irz_pkg::irz_spmv_row_t                        assign_row_i,
    output logic                                          open_valid_o,
    output irz_pkg::axi_addr_t                            open_addr_o,
    output logic                   [        RelBeatW-1:0] open_beats_o,
    // head entries and staged words
    input  logic                   [          NumCtx-1:0] head_ready_i,
    input  logic                   [                 5:0] head_off_i     [NumCtx],
    input  logic                   [          NumCtx-1:0] head_edge_i,
    input  logic                   [        RelBeatW-1:0] arrived_i      [NumCtx],
    // product pick
    output logic                                          pick_valid_o,
    input  logic                                          pick_ready_i,
    output logic                   [            CtxW-1:0] pick_ctx_o,
    output logic                   [          StageW-1:0] pick_word_o,
    output logic                   [                 1:0] pick_sub_o,
    output logic                   [                 5:0] pick_xoff_o,
    output logic                   [                 3:0] pick_kmask_o,
    output logic                   [                 3:0] pick_rmask_o,
    output logic                                          pick_first_o,
    output logic                   [        RelBeatW-1:0] pick_free_to_o,
    // returned sums
    input  logic                                          res_valid_i,
    input  logic                   [            CtxW-1:0] res_ctx_i,
    output logic                                          finish_valid_o,
    output logic                   [irz_pkg::BlkDimW-1:0] finish_row_o,
    // finished rows taken by the scaling stage
    input  logic                                          release_valid_i,
    input  logic                   [            CtxW-1:0] release_ctx_i
);

  import irz_pkg::*;

  logic [         2:0] blk_shift_q;
  logic [         3:0] kmask_edge_q;
  logic [         3:0] rmask_edge_q;
  logic [ BlkDimW-1:0] row_last_q;
  logic [    RelW-1:0] open_phase;

  logic [  NumCtx-1:0] valid_q;
  logic [  NumCtx-1:0] finish_q;
  logic [  NumCtx-1:0] inflight_q;
  logic [  NumCtx-1:0] last_q;
  logic [ BlkDimW-1:0] row_q        [NumCtx];
  logic [ BlkIdxW-1:0] count_q      [NumCtx];
  logic [ BlkIdxW-1:0] blk_q        [NumCtx];
  logic [    RelW-1:0] blk_off_q    [NumCtx];
  logic [RelBeatW-1:0] need_q       [NumCtx];
  logic [RelBeatW-1:0] total_q      [NumCtx];

  logic [  NumCtx-1:0] ready;
  logic [  NumCtx-1:0] issue_grant;
  logic [    CtxW-1:0] issue_ctx;
  logic                issue_pick;
  /* verilator lint_off UNUSEDSIGNAL */
  logic [    RelW-1:0] next_off;
  logic [    RelW-1:0] next_end;
  logic [    RelW-1:0] open_end;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [ BlkIdxW-1:0] next_blk;
  logic                pick_last;

  // command constants, loaded at every clear, which a kill repeats with the same command
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      blk_shift_q  <= '0;
      kmask_edge_q <= '0;
      rmask_edge_q <= '0;
      row_last_q   <= '0;
    end else if (clear_i) begin
      blk_shift_q  <= 3'd4 + elem_shift_in(irz_dtype_e'(cmd_i.desc.dtype));
      kmask_edge_q <= (cmd_i.desc.k[1:0] == 2'd0) ? 4'hF : ((4'd1 << cmd_i.desc.k[1:0]) - 4'd1);
      rmask_edge_q <= (cmd_i.desc.m[1:0] == 2'd0) ? 4'hF : ((4'd1 << cmd_i.desc.m[1:0]) - 4'd1);
      row_last_q   <= cmd_i.mb - 1'b1;
    end
  end

  // row opening
  assign open_valid_o = assign_valid_i && !clear_i;
  assign open_phase = RelW'(assign_row_i.first) << blk_shift_q;
  assign open_addr_o = cmd_i.desc.a_values + {24'd0, open_phase[RelW-1:6], 6'd0};
  assign open_beats_o = RelBeatW'(({34'd0, open_phase[5:0]} + (RelW'(assign_row_i.count) << blk_shift_q) -
                                   RelW'(1)) >> 6) + 1'b1;

  // Ready contexts, from registered state only. A returning sum clears its context's in-flight
  // flag for the next cycle and never reaches the pick in the same cycle, which keeps the sum
  // path of the block unit off the pick. need_q holds the last staging beat of the next block.
  always_comb begin
    for (int c = 0; c < NumCtx; c++) begin
      ready[c] = valid_q[c] && !finish_q[c] && !inflight_q[c] && head_ready_i[c] &&
          (arrived_i[c] > need_q[c]);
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

  assign pick_valid_o = (|ready) && !clear_i;
  assign issue_pick = pick_valid_o && pick_ready_i;

  // picked block, and its context's state after the pick
  assign next_off = blk_off_q[issue_ctx] + (RelW'(1) << blk_shift_q);
  assign next_end = next_off + (RelW'(1) << blk_shift_q) - RelW'(1);
  assign next_blk = blk_q[issue_ctx] + 1'b1;
  assign pick_last = (next_blk == count_q[issue_ctx]);
  assign open_end = {34'd0, open_phase[5:0]} + (RelW'(1) << blk_shift_q) - RelW'(1);

  assign pick_ctx_o = issue_ctx;
  assign pick_word_o = StageW'(blk_off_q[issue_ctx] >> 6);
  assign pick_sub_o = blk_off_q[issue_ctx][5:4];
  assign pick_xoff_o = head_off_i[issue_ctx];
  assign pick_kmask_o = head_edge_i[issue_ctx] ? kmask_edge_q : 4'hF;
  assign pick_rmask_o = (row_q[issue_ctx] == row_last_q) ? rmask_edge_q : 4'hF;
  assign pick_first_o = (blk_q[issue_ctx] == '0);
  assign pick_free_to_o = pick_last ? total_q[issue_ctx] : next_off[RelW-1:6];

  // the last sum of a row closes it
  assign finish_valid_o = res_valid_i && last_q[res_ctx_i] && !clear_i;
  assign finish_row_o = row_q[res_ctx_i];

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
        blk_q[c] <= '0;
        blk_off_q[c] <= '0;
        need_q[c] <= '0;
        total_q[c] <= '0;
      end
    end else if (clear_i) begin
      valid_q <= '0;
      finish_q <= '0;
      inflight_q <= '0;
      last_q <= '0;
    end else begin
      for (int c = 0; c < NumCtx; c++) begin
        if (open_valid_o && (assign_ctx_i == CtxW'(c))) begin
          valid_q[c] <= 1'b1;
          finish_q[c] <= 1'b0;
          inflight_q[c] <= 1'b0;
          last_q[c] <= 1'b0;
          row_q[c] <= assign_row_i.row;
          count_q[c] <= assign_row_i.count;
          blk_q[c] <= '0;
          blk_off_q[c] <= {34'd0, open_phase[5:0]};
          need_q[c] <= open_end[RelW-1:6];
          total_q[c] <= open_beats_o;
        end else begin
          if (issue_pick && issue_grant[c]) begin
            inflight_q[c] <= 1'b1;
            last_q[c] <= pick_last;
            blk_q[c] <= next_blk;
            blk_off_q[c] <= next_off;
            need_q[c] <= next_end[RelW-1:6];
          end else if (res_valid_i && (res_ctx_i == CtxW'(c))) begin
            inflight_q[c] <= 1'b0;
            if (last_q[c]) begin
              finish_q[c] <= 1'b1;
              last_q[c]   <= 1'b0;
            end
          end
          if (release_valid_i && (release_ctx_i == CtxW'(c))) begin
            valid_q[c]  <= 1'b0;
            finish_q[c] <= 1'b0;
          end
        end
      end
    end
  end

  assign ctx_free_o = ~valid_q;
  assign active_o = valid_q & ~finish_q;
  assign busy_o = |valid_q;

`ifndef SYNTHESIS
  property p_res_expected;
    @(posedge clk_i) disable iff (!rst_ni || clear_i)
    res_valid_i |-> inflight_q[res_ctx_i] && valid_q[res_ctx_i];
  endproperty
  assert property (p_res_expected);

  property p_one_product_per_ctx;
    @(posedge clk_i) disable iff (!rst_ni || clear_i) issue_pick |-> !inflight_q[issue_ctx];
  endproperty
  assert property (p_one_product_per_ctx);

  property p_pick_in_row;
    @(posedge clk_i) disable iff (!rst_ni || clear_i)
    pick_valid_o |-> blk_q[issue_ctx] < count_q[issue_ctx];
  endproperty
  assert property (p_pick_in_row);

  property p_release_finished;
    @(posedge clk_i) disable iff (!rst_ni || clear_i)
    release_valid_i |-> valid_q[release_ctx_i] && finish_q[release_ctx_i];
  endproperty
  assert property (p_release_finished);
`endif

endmodule
