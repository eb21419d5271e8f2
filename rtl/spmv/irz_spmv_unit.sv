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

  localparam int unsigned StageW = $clog2(Cfg.StageBlocksPerCtx);
  localparam int unsigned LookW = $clog2(2 * Cfg.Lookahead);
  localparam int unsigned RelBeatW = 34;

  irz_dtype_e                   dtype_q;
  logic                         fp64_q;

  // context table
  logic                         ctx_busy;
  logic       [     NumCtx-1:0] active;
  logic                         open_valid;
  axi_addr_t                    open_addr;
  logic       [   RelBeatW-1:0] open_beats;
  logic       [       CtxW-1:0] res_ctx;
  logic                         finish_valid;
  logic       [    BlkDimW-1:0] finish_row;
  logic                         release_valid;
  logic       [       CtxW-1:0] release_ctx;

  // index requests and lookahead
  logic                         idx_req_busy;
  logic       [        LookW:0] look_free          [NumCtx];
  logic                         beat_room;
  logic                         reserve_valid;
  logic       [       CtxW-1:0] reserve_ctx;
  logic       [  IdxCountW-1:0] reserve_count;
  logic                         beat_reserve_valid;
  logic       [            2:0] beat_reserve_beats;
  logic                         idx_busy;
  logic       [     NumCtx-1:0] head_ready;
  logic       [            5:0] head_off           [NumCtx];
  logic       [     NumCtx-1:0] head_edge;

  // staging
  logic                         stage_busy;
  logic       [   RelBeatW-1:0] arrived            [NumCtx];
  logic                         free_valid;
  logic       [       CtxW-1:0] free_ctx;
  logic       [   RelBeatW-1:0] free_to;
  logic                         stage_read;
  logic       [CtxW+StageW-1:0] stage_addr;
  axi_data_t                    stage_data;

  // product pick and issue
  logic                         pick_valid;
  logic                         pick_ready;
  logic                         issue_pick;
  logic       [       CtxW-1:0] pick_ctx;
  logic       [     StageW-1:0] pick_word;
  logic       [            1:0] pick_sub;
  logic                         xbuf_read;
  logic       [       CtxW-1:0] xbuf_ctx;
  logic       [      2*128-1:0] xbuf_data;
  logic       [            5:0] pick_xoff;
  logic       [            3:0] pick_kmask;
  logic       [            3:0] pick_rmask;
  logic                         pick_first;
  logic       [   RelBeatW-1:0] pick_free_to;
  logic                         issue_busy;
  logic                         sent_valid;
  logic       [       CtxW-1:0] sent_ctx;
  logic                         sent_first;
  logic                         sum_busy;

  // type of the command, loaded at every clear
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      dtype_q <= TypeFp32;
      fp64_q  <= 1'b0;
    end else if (clear_i) begin
      dtype_q <= irz_dtype_e'(cmd_i.desc.dtype);
      fp64_q  <= (irz_dtype_e'(cmd_i.desc.dtype) == TypeFp64);
    end
  end
  assign res_ctx = CtxW'(spmv_res_i.ctx);
  assign issue_pick = pick_valid && pick_ready;

  irz_spmv_unit_ctx #(
      .Cfg(Cfg)
  ) u_ctx (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .clear_i        (clear_i),
      .cmd_i          (cmd_i),
      .busy_o         (ctx_busy),
      .ctx_free_o     (ctx_free_o),
      .active_o       (active),
      .assign_valid_i (assign_valid_i),
      .assign_ctx_i   (assign_ctx_i),
      .assign_row_i   (assign_row_i),
      .open_valid_o   (open_valid),
      .open_addr_o    (open_addr),
      .open_beats_o   (open_beats),
      .head_ready_i   (head_ready),
      .head_off_i     (head_off),
      .head_edge_i    (head_edge),
      .arrived_i      (arrived),
      .pick_valid_o   (pick_valid),
      .pick_ready_i   (pick_ready),
      .pick_ctx_o     (pick_ctx),
      .pick_word_o    (pick_word),
      .pick_sub_o     (pick_sub),
      .pick_xoff_o    (pick_xoff),
      .pick_kmask_o   (pick_kmask),
      .pick_rmask_o   (pick_rmask),
      .pick_first_o   (pick_first),
      .pick_free_to_o (pick_free_to),
      .res_valid_i    (spmv_res_valid_i),
      .res_ctx_i      (res_ctx),
      .finish_valid_o (finish_valid),
      .finish_row_o   (finish_row),
      .release_valid_i(release_valid),
      .release_ctx_i  (release_ctx)
  );

  irz_spmv_unit_idx_req #(
      .Cfg(Cfg)
  ) u_idx_req (
      .clk_i               (clk_i),
      .rst_ni              (rst_ni),
      .clear_i             (clear_i),
      .cmd_i               (cmd_i),
      .busy_o              (idx_req_busy),
      .open_valid_i        (open_valid),
      .open_ctx_i          (assign_ctx_i),
      .open_first_i        (assign_row_i.first),
      .open_count_i        (assign_row_i.count),
      .active_i            (active),
      .look_free_i         (look_free),
      .beat_room_i         (beat_room),
      .reserve_valid_o     (reserve_valid),
      .reserve_ctx_o       (reserve_ctx),
      .reserve_count_o     (reserve_count),
      .beat_reserve_valid_o(beat_reserve_valid),
      .beat_reserve_beats_o(beat_reserve_beats),
      .idx_req_valid_o     (idx_req_valid_o),
      .idx_req_ready_i     (idx_req_ready_i),
      .idx_req_o           (idx_req_o)
  );

  irz_spmv_idx_buf #(
      .Cfg(Cfg)
  ) u_idx_buf (
      .clk_i               (clk_i),
      .rst_ni              (rst_ni),
      .clear_i             (clear_i),
      .cmd_i               (cmd_i),
      .busy_o              (idx_busy),
      .reserve_valid_i     (reserve_valid),
      .reserve_ctx_i       (reserve_ctx),
      .reserve_count_i     (reserve_count),
      .free_o              (look_free),
      .beat_reserve_valid_i(beat_reserve_valid),
      .beat_reserve_beats_i(beat_reserve_beats),
      .beat_room_o         (beat_room),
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
      .head_off_o          (head_off),
      .head_edge_o         (head_edge),
      .head_pop_i          (issue_pick),
      .head_pop_ctx_i      (pick_ctx),
      .xrd_valid_o         (xrd_valid_o),
      .xrd_slot_o          (xrd_slot_o),
      .xrd_off_o           (xrd_off_o),
      .xrd_grant_i         (xrd_grant_i),
      .xrd_data_i          (xrd_data_i),
      .xbuf_read_i         (xbuf_read),
      .xbuf_ctx_i          (xbuf_ctx),
      .xbuf_data_o         (xbuf_data)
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
      .active_i      (active),
      .arrived_o     (arrived),
      .free_valid_i  (free_valid),
      .free_ctx_i    (free_ctx),
      .free_to_i     (free_to),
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

  irz_spmv_unit_issue #(
      .Cfg(Cfg)
  ) u_issue (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .clear_i       (clear_i),
      .dtype_i       (dtype_q),
      .busy_o        (issue_busy),
      .pick_valid_i  (pick_valid),
      .pick_ready_o  (pick_ready),
      .pick_ctx_i    (pick_ctx),
      .pick_word_i   (pick_word),
      .pick_sub_i    (pick_sub),
      .pick_xoff_i   (pick_xoff),
      .pick_kmask_i  (pick_kmask),
      .pick_rmask_i  (pick_rmask),
      .pick_first_i  (pick_first),
      .pick_free_to_i(pick_free_to),
      .free_valid_o  (free_valid),
      .free_ctx_o    (free_ctx),
      .free_to_o     (free_to),
      .stage_read_o  (stage_read),
      .stage_addr_o  (stage_addr),
      .stage_data_i  (stage_data),
      .xbuf_read_o   (xbuf_read),
      .xbuf_ctx_o    (xbuf_ctx),
      .xbuf_data_i   (xbuf_data),
      .spmv_valid_o  (spmv_valid_o),
      .spmv_ready_i  (spmv_ready_i),
      .spmv_prod_o   (spmv_prod_o),
      .sent_valid_o  (sent_valid),
      .sent_ctx_o    (sent_ctx),
      .sent_first_o  (sent_first)
  );

  irz_spmv_unit_sum #(
      .Cfg(Cfg)
  ) u_sum (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .clear_i        (clear_i),
      .fp64_i         (fp64_q),
      .busy_o         (sum_busy),
      .sent_valid_i   (sent_valid),
      .sent_ctx_i     (sent_ctx),
      .sent_first_i   (sent_first),
      .sum_o          (spmv_sum_o),
      .res_valid_i    (spmv_res_valid_i),
      .res_i          (spmv_res_i),
      .finish_valid_i (finish_valid),
      .finish_row_i   (finish_row),
      .done_valid_o   (done_valid_o),
      .done_ready_i   (done_ready_i),
      .done_o         (done_o),
      .release_valid_o(release_valid),
      .release_ctx_o  (release_ctx)
  );

  assign busy_o = ctx_busy || idx_busy || stage_busy || idx_req_busy || issue_busy || sum_busy;

`ifndef SYNTHESIS
  property p_assign_free;
    @(posedge clk_i) disable iff (!rst_ni || clear_i) assign_valid_i |-> ctx_free_o[assign_ctx_i];
  endproperty
  assert property (p_assign_free);

  property p_assign_nonempty;
    @(posedge clk_i) disable iff (!rst_ni || clear_i) assign_valid_i |-> assign_row_i.count != '0;
  endproperty
  assert property (p_assign_nonempty);
`endif

endmodule
