module irz_gemm_scan #(
    parameter irz_pkg::irz_cfg_t Cfg = irz_pkg::IrzDefaultCfg
) (
    input  logic                                           clk_i,
    input  logic                                           rst_ni,
    input  logic                                           cmd_start_i,
    input  irz_pkg::irz_cmd_t                              cmd_i,
    input  logic                                           kill_i,
    output logic                                           idle_o,
    output logic                                           err_valid_o,
    output irz_pkg::irz_err_t                              err_o,
    // RdMetaRow
    output logic                                           row_rd_req_valid_o,
    input  logic                                           row_rd_req_ready_i,
    output irz_pkg::irz_rd_req_t                           row_rd_req_o,
    input  logic                                           row_rd_rsp_valid_i,
    output logic                                           row_rd_rsp_ready_o,
    input  irz_pkg::irz_rd_rsp_t                           row_rd_rsp_i,
    // RdMetaIdx
    output logic                                           idx_rd_req_valid_o,
    input  logic                                           idx_rd_req_ready_i,
    output irz_pkg::irz_rd_req_t                           idx_rd_req_o,
    input  logic                                           idx_rd_rsp_valid_i,
    output logic                                           idx_rd_rsp_ready_o,
    input  irz_pkg::irz_rd_rsp_t                           idx_rd_rsp_i,
    // RdMetaB
    output logic                                           btab_rd_req_valid_o,
    input  logic                                           btab_rd_req_ready_i,
    output irz_pkg::irz_rd_req_t                           btab_rd_req_o,
    input  logic                                           btab_rd_rsp_valid_i,
    output logic                                           btab_rd_rsp_ready_o,
    input  irz_pkg::irz_rd_rsp_t                           btab_rd_rsp_i,
    // window plan
    output logic                                           plan_valid_o,
    input  logic                                           plan_ready_i,
    output irz_pkg::irz_gemm_plan_t                        plan_o,
    // base of the next panel pass, found by the k-merge's walk of the row's B indices
    input  logic                                           pass_valid_i,
    output logic                                           pass_ready_o,
    input  logic                    [irz_pkg::BlkDimW-1:0] pass_base_i
);

  import irz_pkg::*;
  import irz_gemm_scan_pkg::*;

  localparam int unsigned AwinHalfBlocks4 = Cfg.AwinBytes / 2 / 16;

  logic                                       start;
  logic                                       active_q;
  logic          [             PanelColW-1:0] panel_cols_q;
  pos_t                                       block_limit_q;
  logic          [             PanelColW-1:0] panel_cols;
  pos_t                                       awin_limit;
  pos_t                                       block_limit;

  logic                                       rowptr_busy;
  logic                                       rowptr_err_valid;
  irz_err_t                                   rowptr_err;
  logic                                       row_valid;
  logic                                       row_ready;
  irz_spmv_row_t                              row;
  logic                                       idx_busy;
  logic                                       idx_req_valid;
  logic                                       idx_req_ready;
  idx_req_t                                   idx_req;
  logic                                       beat_valid;
  logic                                       beat_ready;
  idx_beat_t                                  beat;

  logic                                       req_busy;
  logic                                       seg_push_valid;
  logic                                       seg_push_ready;
  seg_t                                       seg_push;
  logic                                       seg_valid;
  logic                                       seg_ready;
  seg_t                                       seg;
  logic                                       dec_push_valid;
  logic                                       dec_push_ready;
  decision_t                                  dec_push;
  logic                                       dec_valid;
  logic                                       dec_ready;
  decision_t                                  dec;

  logic                                       tag_busy;
  logic                                       tag_err_valid;
  irz_err_t                                   tag_err;
  logic                                       look_push_valid;
  logic                                       look_push_ready;
  lookup_t                                    look_push;
  logic                                       look_valid;
  logic                                       look_ready;
  lookup_t                                    look;
  logic                                       miss_valid;
  logic                                       miss_ready;
  col_t                                       miss_k;

  logic                                       bfetch_busy;
  logic                                       bfetch_err_valid;
  irz_err_t                                   bfetch_err;
  logic                                       fill_valid;
  logic                                       fill_ready;
  brow_t                                      fill;

  logic                                       walk_busy;
  logic                                       walk_err_valid;
  irz_err_t                                   walk_err;
  logic                                       walk_done;
  logic                                       sum_valid;
  logic                                       sum_ready;
  row_sum_t                                   sum;
  logic                                       win_busy;
  /* verilator lint_off UNUSEDSIGNAL */
  logic          [    $clog2(SegDepth+1)-1:0] seg_count;
  logic          [$clog2(AheadIndices+1)-1:0] look_count;
  logic          [$clog2(RowInfoDepth+1)-1:0] dec_count;
  /* verilator lint_on UNUSEDSIGNAL */

  assign start = cmd_start_i &&
      ((cmd_i.desc.opcode == OpSpgemm) || (cmd_i.desc.opcode == OpSymbolic));

  // accumulator half and A window half in blocks
  assign panel_cols = PanelColW'(acc_half_blocks(Cfg, cmd_i.desc.dtype == TypeFp64));
  assign awin_limit = pos_t'(AwinHalfBlocks4) >> elem_shift_in(irz_dtype_e'(cmd_i.desc.dtype));
  assign block_limit = ((cmd_i.desc.opcode == OpSymbolic) || (awin_limit > pos_t'(MergeEntries))) ?
      pos_t'(MergeEntries) : awin_limit;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      active_q <= 1'b0;
    end else if (kill_i) begin
      active_q <= 1'b0;
    end else if (start) begin
      active_q <= 1'b1;
    end else if (walk_done) begin
      active_q <= 1'b0;
    end
  end

  always_ff @(posedge clk_i) begin
    if (start) begin
      panel_cols_q  <= panel_cols;
      block_limit_q <= block_limit;
    end
  end

  // a row pointers and indices
  irz_meta_rowptr u_rowptr (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .start_i       (start),
      .cmd_i         (cmd_i),
      .kill_i        (kill_i),
      .busy_o        (rowptr_busy),
      .err_valid_o   (rowptr_err_valid),
      .err_o         (rowptr_err),
      .rd_req_valid_o(row_rd_req_valid_o),
      .rd_req_ready_i(row_rd_req_ready_i),
      .rd_req_o      (row_rd_req_o),
      .rd_rsp_valid_i(row_rd_rsp_valid_i),
      .rd_rsp_ready_o(row_rd_rsp_ready_o),
      .rd_rsp_i      (row_rd_rsp_i),
      .row_valid_o   (row_valid),
      .row_ready_i   (row_ready),
      .row_o         (row)
  );

  irz_gemm_scan_idx u_idx (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .start_i       (start),
      .kill_i        (kill_i),
      .busy_o        (idx_busy),
      .req_valid_i   (idx_req_valid),
      .req_ready_o   (idx_req_ready),
      .req_i         (idx_req),
      .rd_req_valid_o(idx_rd_req_valid_o),
      .rd_req_ready_i(idx_rd_req_ready_i),
      .rd_req_o      (idx_rd_req_o),
      .rd_rsp_valid_i(idx_rd_rsp_valid_i),
      .rd_rsp_ready_o(idx_rd_rsp_ready_o),
      .rd_rsp_i      (idx_rd_rsp_i),
      .beat_valid_o  (beat_valid),
      .beat_ready_i  (beat_ready),
      .beat_o        (beat)
  );

  // index requests and segments
  irz_gemm_scan_req u_req (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .start_i        (start),
      .cmd_i          (cmd_i),
      .kill_i         (kill_i),
      .panel_cols_i   (panel_cols_q),
      .busy_o         (req_busy),
      .row_valid_i    (row_valid),
      .row_ready_o    (row_ready),
      .row_i          (row),
      .dec_valid_i    (dec_valid),
      .dec_ready_o    (dec_ready),
      .dec_i          (dec),
      .pass_valid_i   (pass_valid_i),
      .pass_ready_o   (pass_ready_o),
      .pass_base_i    (col_t'(pass_base_i)),
      .credit_return_i(look_valid && look_ready),
      .idx_req_valid_o(idx_req_valid),
      .idx_req_ready_i(idx_req_ready),
      .idx_req_o      (idx_req),
      .seg_valid_o    (seg_push_valid),
      .seg_ready_i    (seg_push_ready),
      .seg_o          (seg_push)
  );

  irz_fifo_ram #(
      .T    (seg_t),
      .Depth(SegDepth)
  ) u_seg (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (kill_i || start),
      .in_valid_i (seg_push_valid),
      .in_ready_o (seg_push_ready),
      .in_data_i  (seg_push),
      .out_valid_o(seg_valid),
      .out_ready_i(seg_ready),
      .out_data_o (seg),
      .count_o    (seg_count)
  );

  // table tags and misses
  irz_gemm_scan_tag u_tag (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .start_i      (start),
      .kb_i         (cmd_i.kb),
      .kill_i       (kill_i),
      .busy_o       (tag_busy),
      .err_valid_o  (tag_err_valid),
      .err_o        (tag_err),
      .beat_valid_i (beat_valid),
      .beat_ready_o (beat_ready),
      .beat_i       (beat),
      .look_valid_o (look_push_valid),
      .look_ready_i (look_push_ready),
      .look_o       (look_push),
      .miss_valid_o (miss_valid),
      .miss_ready_i (miss_ready),
      .miss_k_o     (miss_k),
      .fill_return_i(fill_valid && fill_ready)
  );

  // indices wait here for the b rows they missed
  irz_fifo_ram #(
      .T    (lookup_t),
      .Depth(AheadIndices)
  ) u_ahead (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (kill_i || start),
      .in_valid_i (look_push_valid),
      .in_ready_o (look_push_ready),
      .in_data_i  (look_push),
      .out_valid_o(look_valid),
      .out_ready_i(look_ready),
      .out_data_o (look),
      .count_o    (look_count)
  );

  irz_gemm_scan_bfetch u_bfetch (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .start_i       (start),
      .cmd_i         (cmd_i),
      .kill_i        (kill_i),
      .busy_o        (bfetch_busy),
      .err_valid_o   (bfetch_err_valid),
      .err_o         (bfetch_err),
      .miss_valid_i  (miss_valid),
      .miss_ready_o  (miss_ready),
      .miss_k_i      (miss_k),
      .rd_req_valid_o(btab_rd_req_valid_o),
      .rd_req_ready_i(btab_rd_req_ready_i),
      .rd_req_o      (btab_rd_req_o),
      .rd_rsp_valid_i(btab_rd_rsp_valid_i),
      .rd_rsp_ready_o(btab_rd_rsp_ready_o),
      .rd_rsp_i      (btab_rd_rsp_i),
      .fill_valid_o  (fill_valid),
      .fill_ready_i  (fill_ready),
      .fill_o        (fill)
  );

  // table data, row extents and the plan
  irz_gemm_scan_walk u_walk (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .start_i     (start),
      .a_colidx_i  (cmd_i.desc.a_colidx),
      .kill_i      (kill_i),
      .busy_o      (walk_busy),
      .err_valid_o (walk_err_valid),
      .err_o       (walk_err),
      .done_o      (walk_done),
      .seg_valid_i (seg_valid),
      .seg_ready_o (seg_ready),
      .seg_i       (seg),
      .look_valid_i(look_valid),
      .look_ready_o(look_ready),
      .look_i      (look),
      .fill_valid_i(fill_valid),
      .fill_ready_o(fill_ready),
      .fill_i      (fill),
      .sum_valid_o (sum_valid),
      .sum_ready_i (sum_ready),
      .sum_o       (sum),
      .plan_valid_o(plan_valid_o),
      .plan_ready_i(plan_ready_i),
      .plan_o      (plan_o)
  );

  // window former
  irz_gemm_scan_win #(
      .Cfg(Cfg)
  ) u_win (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .start_i      (start),
      .cmd_i        (cmd_i),
      .kill_i       (kill_i),
      .busy_o       (win_busy),
      .panel_cols_i (panel_cols_q),
      .block_limit_i(block_limit_q),
      .sum_valid_i  (sum_valid),
      .sum_ready_o  (sum_ready),
      .sum_i        (sum),
      .dec_valid_o  (dec_push_valid),
      .dec_ready_i  (dec_push_ready),
      .dec_o        (dec_push)
  );

  // at most one decision per row waiting for its replay
  irz_fifo_ram #(
      .T    (decision_t),
      .Depth(RowInfoDepth)
  ) u_dec (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (kill_i || start),
      .in_valid_i (dec_push_valid),
      .in_ready_o (dec_push_ready),
      .in_data_i  (dec_push),
      .out_valid_o(dec_valid),
      .out_ready_i(dec_ready),
      .out_data_o (dec),
      .count_o    (dec_count)
  );

  // error events, a row pointers first
  always_comb begin
    err_valid_o = rowptr_err_valid || tag_err_valid || walk_err_valid || bfetch_err_valid;
    err_o = bfetch_err;
    if (rowptr_err_valid) begin
      err_o = rowptr_err;
    end else if (tag_err_valid) begin
      err_o = tag_err;
    end else if (walk_err_valid) begin
      err_o = walk_err;
    end
  end

  assign idle_o = !active_q && !rowptr_busy && !idx_busy && !req_busy && (seg_count == '0) &&
      !tag_busy && (look_count == '0) && !bfetch_busy && !walk_busy && !win_busy && (dec_count == '0);

`ifndef SYNTHESIS
  property p_plan_hold;
    @(posedge clk_i) disable iff (!rst_ni || kill_i)
    plan_valid_o && !plan_ready_i |=> plan_valid_o && $stable(
        plan_o
    );
  endproperty
  assert property (p_plan_hold);

  property p_ahead_room;
    @(posedge clk_i) disable iff (!rst_ni) look_push_valid |-> look_push_ready;
  endproperty
  assert property (p_ahead_room);

  property p_dec_room;
    @(posedge clk_i) disable iff (!rst_ni) dec_push_valid |-> dec_push_ready;
  endproperty
  assert property (p_dec_room);

  property p_no_plan_when_idle;
    @(posedge clk_i) disable iff (!rst_ni) plan_valid_o |-> !idle_o;
  endproperty
  assert property (p_no_plan_when_idle);
`endif

endmodule
