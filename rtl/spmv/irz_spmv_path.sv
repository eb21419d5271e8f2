module irz_spmv_path #(
    parameter irz_pkg::irz_cfg_t Cfg = irz_pkg::IrzDefaultCfg
) (
    input  logic                                               clk_i,
    input  logic                                               rst_ni,
    input  logic                                               cmd_start_i,
    input  irz_pkg::irz_cmd_t                                  cmd_i,
    input  logic                                               kill_i,
    output logic                                               idle_o,
    output logic                                               flag_invalid_o,
    output logic                                               flag_overflow_o,
    // rows and column indices from the metadata fetcher
    input  logic                                               row_valid_i,
    output logic                                               row_ready_o,
    input  irz_pkg::irz_spmv_row_t                             row_i,
    output logic                                               idx_req_valid_o,
    input  logic                                               idx_req_ready_i,
    output irz_pkg::irz_spmv_idx_req_t                         idx_req_o,
    input  logic                                               idx_valid_i,
    output logic                                               idx_ready_o,
    input  irz_pkg::irz_spmv_idx_beat_t                        idx_i,
    // RdSpmvA0 to RdSpmvA3
    output logic                        [    Cfg.NumUnits-1:0] a_rd_req_valid_o,
    input  logic                        [    Cfg.NumUnits-1:0] a_rd_req_ready_i,
    output irz_pkg::irz_rd_req_t                               a_rd_req_o         [Cfg.NumUnits],
    input  logic                        [    Cfg.NumUnits-1:0] a_rd_rsp_valid_i,
    output logic                        [    Cfg.NumUnits-1:0] a_rd_rsp_ready_o,
    input  irz_pkg::irz_rd_rsp_t                               a_rd_rsp_i         [Cfg.NumUnits],
    // RdGather0 and RdGather1
    output logic                        [                 1:0] x_rd_req_valid_o,
    input  logic                        [                 1:0] x_rd_req_ready_i,
    output irz_pkg::irz_rd_req_t                               x_rd_req_o         [           2],
    input  logic                        [                 1:0] x_rd_rsp_valid_i,
    output logic                        [                 1:0] x_rd_rsp_ready_o,
    input  irz_pkg::irz_rd_rsp_t                               x_rd_rsp_i         [           2],
    // drained C blocks of SPMM
    input  logic                                               cblk_valid_i,
    output logic                                               cblk_ready_o,
    input  irz_pkg::irz_gemm_cblk_t                            cblk_i,
    // RdYOld
    output logic                                               yold_rd_req_valid_o,
    input  logic                                               yold_rd_req_ready_i,
    output irz_pkg::irz_rd_req_t                               yold_rd_req_o,
    input  logic                                               yold_rd_rsp_valid_i,
    output logic                                               yold_rd_rsp_ready_o,
    input  irz_pkg::irz_rd_rsp_t                               yold_rd_rsp_i,
    // block array, spmv form
    output logic                        [    Cfg.NumUnits-1:0] spmv_valid_o,
    input  logic                        [    Cfg.NumUnits-1:0] spmv_ready_i,
    output irz_pkg::irz_spmv_prod_t                            spmv_prod_o        [Cfg.NumUnits],
    output logic                        [irz_pkg::RawVecW-1:0] spmv_sum_o         [Cfg.NumUnits],
    input  logic                        [    Cfg.NumUnits-1:0] spmv_res_valid_i,
    input  irz_pkg::irz_spmv_sum_t                             spmv_res_i         [Cfg.NumUnits],
    // WrSpmvY
    output logic                                               y_wr_valid_o,
    input  logic                                               y_wr_ready_i,
    output irz_pkg::irz_wr_beat_t                              y_wr_o
);

  import irz_pkg::*;

  localparam int unsigned NumUnits = Cfg.NumUnits;
  localparam int unsigned NumCtx = Cfg.SpmvCtxPerUnit;
  localparam int unsigned CtxW = $clog2(NumCtx);
  localparam int unsigned UnitW = $clog2(NumUnits);
  localparam int unsigned SlotW = $clog2(Cfg.GatherLines);
  localparam int unsigned DoneSources = NumUnits + 1;

  if (UnitW + CtxW > SpmvCtxW) begin : gen_ctx_check
    $error("irz_spmv_path: more contexts than the context id can name");
  end
  if (Cfg.Lookahead > 64) begin : gen_look_check
    $error("irz_spmv_path: Lookahead above one granule of indices");
  end
  if (Cfg.StageBlocksPerCtx < 4) begin : gen_stage_check
    $error("irz_spmv_path: staging must hold a 4-beat burst");
  end

  logic                                        rst_n;
  logic                                        cmd_start;
  irz_cmd_t                                    cmd;
  logic                                        kill;
  logic                                        clear;

  logic                                        dispatch_busy;
  logic              [             NumCtx-1:0] ctx_free           [NumUnits];
  logic              [           NumUnits-1:0] assign_valid;
  logic              [               CtxW-1:0] assign_ctx         [NumUnits];
  irz_spmv_row_t                               assign_row;
  logic                                        empty_valid;
  logic                                        empty_ready;
  irz_spmv_rowvec_t                            empty_row;

  logic              [           NumUnits-1:0] unit_busy;
  logic              [           NumUnits-1:0] unit_idx_req_valid;
  logic              [           NumUnits-1:0] unit_idx_req_ready;
  irz_spmv_idx_req_t                           unit_idx_req       [NumUnits];
  /* verilator lint_off UNUSEDSIGNAL */
  logic              [           NumUnits-1:0] idx_req_grant;
  /* verilator lint_on UNUSEDSIGNAL */
  logic              [              UnitW-1:0] idx_req_unit;
  logic              [              UnitW-1:0] idx_req_sel;
  logic                                        idx_lock_q;
  logic              [              UnitW-1:0] idx_lock_unit_q;
  logic              [           NumUnits-1:0] unit_idx_valid;
  logic              [           NumUnits-1:0] unit_idx_ready;
  logic              [              UnitW-1:0] idx_unit;

  logic              [           NumUnits-1:0] look_valid;
  logic              [                   31:0] look_line          [NumUnits];
  logic              [           NumUnits-1:0] look_grant;
  logic              [              SlotW-1:0] look_slot          [NumUnits];
  logic              [    Cfg.GatherLines-1:0] filled;
  logic                                        fill_valid;
  logic              [              SlotW-1:0] fill_slot;
  logic              [           NumUnits-1:0] xrd_valid;
  logic              [              SlotW-1:0] xrd_slot           [NumUnits];
  logic              [                    5:0] xrd_off            [NumUnits];
  logic              [           NumUnits-1:0] xrd_grant;
  logic              [              2*128-1:0] xrd_data           [NumUnits];
  logic                                        gather_busy;

  logic              [           NumUnits-1:0] done_valid;
  logic              [           NumUnits-1:0] done_ready;
  irz_spmv_rowvec_t                            done_row           [NumUnits];
  logic              [        DoneSources-1:0] done_req;
  logic              [        DoneSources-1:0] done_grant;
  logic              [$clog2(DoneSources)-1:0] done_src;
  irz_spmv_rowvec_t                            scale_in;
  logic                                        scale_in_ready;
  logic                                        scale_busy;

  // reset stage and command boundary register
  irz_rst_stage u_rst_stage (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .rst_no(rst_n)
  );

  irz_cmd_reg u_cmd_reg (
      .clk_i      (clk_i),
      .rst_ni     (rst_n),
      .cmd_start_i(cmd_start_i),
      .cmd_i      (cmd_i),
      .kill_i     (kill_i),
      .cmd_start_o(cmd_start),
      .cmd_o      (cmd),
      .kill_o     (kill)
  );

  assign clear = cmd_start || kill;

  // row dispatch
  irz_spmv_dispatch #(
      .Cfg(Cfg)
  ) u_dispatch (
      .clk_i         (clk_i),
      .rst_ni        (rst_n),
      .clear_i       (clear),
      .busy_o        (dispatch_busy),
      .row_valid_i   (row_valid_i),
      .row_ready_o   (row_ready_o),
      .row_i         (row_i),
      .ctx_free_i    (ctx_free),
      .assign_valid_o(assign_valid),
      .assign_ctx_o  (assign_ctx),
      .assign_row_o  (assign_row),
      .empty_valid_o (empty_valid),
      .empty_ready_i (empty_ready),
      .empty_row_o   (empty_row)
  );

  // column index requests, one unit per cycle
  irz_rr_arb #(
      .N(NumUnits)
  ) u_idx_req_arb (
      .clk_i      (clk_i),
      .rst_ni     (rst_n),
      .req_i      (unit_idx_req_valid),
      .grant_o    (idx_req_grant),
      .grant_idx_o(idx_req_unit),
      .advance_i  (idx_req_valid_o && idx_req_ready_i)
  );

  // the chosen unit is held until its request is taken
  assign idx_req_sel = idx_lock_q ? idx_lock_unit_q : idx_req_unit;

  always_comb begin
    idx_req_valid_o = |unit_idx_req_valid;
    idx_req_o = unit_idx_req[idx_req_sel];
    idx_req_o.ctx = SpmvCtxW'({idx_req_sel, CtxW'(unit_idx_req[idx_req_sel].ctx)});
    for (int u = 0; u < NumUnits; u++) begin
      unit_idx_req_ready[u] = idx_req_ready_i && (idx_req_sel == UnitW'(u));
    end
  end

  always_ff @(posedge clk_i or negedge rst_n) begin
    if (!rst_n) begin
      idx_lock_q <= 1'b0;
      idx_lock_unit_q <= '0;
    end else if (clear) begin
      idx_lock_q <= 1'b0;
    end else begin
      idx_lock_q <= idx_req_valid_o && !idx_req_ready_i;
      idx_lock_unit_q <= idx_req_sel;
    end
  end

  // index beats go to the owning unit
  assign idx_unit = UnitW'(idx_i.ctx >> CtxW);
  assign idx_ready_o = unit_idx_ready[idx_unit];

  always_comb begin
    for (int u = 0; u < NumUnits; u++) begin
      unit_idx_valid[u] = idx_valid_i && (idx_unit == UnitW'(u));
    end
  end

  // block units
  for (genvar u = 0; u < NumUnits; u++) begin : gen_unit
    irz_spmv_unit #(
        .Cfg(Cfg)
    ) u_unit (
        .clk_i           (clk_i),
        .rst_ni          (rst_n),
        .clear_i         (clear),
        .cmd_i           (cmd),
        .busy_o          (unit_busy[u]),
        .ctx_free_o      (ctx_free[u]),
        .assign_valid_i  (assign_valid[u]),
        .assign_ctx_i    (assign_ctx[u]),
        .assign_row_i    (assign_row),
        .idx_req_valid_o (unit_idx_req_valid[u]),
        .idx_req_ready_i (unit_idx_req_ready[u]),
        .idx_req_o       (unit_idx_req[u]),
        .idx_valid_i     (unit_idx_valid[u]),
        .idx_ready_o     (unit_idx_ready[u]),
        .idx_i           (idx_i),
        .look_valid_o    (look_valid[u]),
        .look_line_o     (look_line[u]),
        .look_grant_i    (look_grant[u]),
        .look_slot_i     (look_slot[u]),
        .filled_i        (filled),
        .fill_valid_i    (fill_valid),
        .fill_slot_i     (fill_slot),
        .xrd_valid_o     (xrd_valid[u]),
        .xrd_slot_o      (xrd_slot[u]),
        .xrd_off_o       (xrd_off[u]),
        .xrd_grant_i     (xrd_grant[u]),
        .xrd_data_i      (xrd_data[u]),
        .a_req_valid_o   (a_rd_req_valid_o[u]),
        .a_req_ready_i   (a_rd_req_ready_i[u]),
        .a_req_o         (a_rd_req_o[u]),
        .a_rsp_valid_i   (a_rd_rsp_valid_i[u]),
        .a_rsp_ready_o   (a_rd_rsp_ready_o[u]),
        .a_rsp_i         (a_rd_rsp_i[u]),
        .spmv_valid_o    (spmv_valid_o[u]),
        .spmv_ready_i    (spmv_ready_i[u]),
        .spmv_prod_o     (spmv_prod_o[u]),
        .spmv_sum_o      (spmv_sum_o[u]),
        .spmv_res_valid_i(spmv_res_valid_i[u]),
        .spmv_res_i      (spmv_res_i[u]),
        .done_valid_o    (done_valid[u]),
        .done_ready_i    (done_ready[u]),
        .done_o          (done_row[u])
    );
  end

  // gather cache
  irz_spmv_gather #(
      .Cfg(Cfg)
  ) u_gather (
      .clk_i         (clk_i),
      .rst_ni        (rst_n),
      .clear_i       (clear),
      .cmd_i         (cmd),
      .busy_o        (gather_busy),
      .look_valid_i  (look_valid),
      .look_line_i   (look_line),
      .look_grant_o  (look_grant),
      .look_slot_o   (look_slot),
      .rd_valid_i    (xrd_valid),
      .rd_slot_i     (xrd_slot),
      .rd_off_i      (xrd_off),
      .rd_grant_o    (xrd_grant),
      .rd_data_o     (xrd_data),
      .filled_o      (filled),
      .fill_valid_o  (fill_valid),
      .fill_slot_o   (fill_slot),
      .rd_req_valid_o(x_rd_req_valid_o),
      .rd_req_ready_i(x_rd_req_ready_i),
      .rd_req_o      (x_rd_req_o),
      .rd_rsp_valid_i(x_rd_rsp_valid_i),
      .rd_rsp_ready_o(x_rd_rsp_ready_o),
      .rd_rsp_i      (x_rd_rsp_i)
  );

  // finished rows to the scaling stage
  assign done_req = {empty_valid, done_valid};

  irz_rr_arb #(
      .N(DoneSources)
  ) u_done_arb (
      .clk_i      (clk_i),
      .rst_ni     (rst_n),
      .req_i      (done_req),
      .grant_o    (done_grant),
      .grant_idx_o(done_src),
      .advance_i  (scale_in_ready)
  );

  assign scale_in = (done_src == ($clog2(
      DoneSources
  ))'(NumUnits)) ? empty_row : done_row[UnitW'(done_src)];
  assign done_ready = done_grant[NumUnits-1:0] & {NumUnits{scale_in_ready}};
  assign empty_ready = done_grant[NumUnits] && scale_in_ready;

  // scaling and dense output writes of SPMV and SPMM
  irz_scale u_scale (
      .clk_i          (clk_i),
      .rst_ni         (rst_n),
      .cmd_start_i    (cmd_start),
      .cmd_i          (cmd),
      .kill_i         (kill),
      .busy_o         (scale_busy),
      .flag_invalid_o (flag_invalid_o),
      .flag_overflow_o(flag_overflow_o),
      .row_valid_i    (|done_req),
      .row_ready_o    (scale_in_ready),
      .row_i          (scale_in),
      .cblk_valid_i   (cblk_valid_i),
      .cblk_ready_o   (cblk_ready_o),
      .cblk_i         (cblk_i),
      .rd_req_valid_o (yold_rd_req_valid_o),
      .rd_req_ready_i (yold_rd_req_ready_i),
      .rd_req_o       (yold_rd_req_o),
      .rd_rsp_valid_i (yold_rd_rsp_valid_i),
      .rd_rsp_ready_o (yold_rd_rsp_ready_o),
      .rd_rsp_i       (yold_rd_rsp_i),
      .wr_valid_o     (y_wr_valid_o),
      .wr_ready_i     (y_wr_ready_i),
      .wr_o           (y_wr_o)
  );

  assign idle_o = !(|unit_busy) && !gather_busy && !dispatch_busy && !scale_busy;

`ifndef SYNTHESIS
  property p_idx_req_hold;
    @(posedge clk_i) disable iff (!rst_n || clear)
    idx_req_valid_o && !idx_req_ready_i |=> idx_req_valid_o && $stable(
        idx_req_o
    );
  endproperty
  assert property (p_idx_req_hold);

  property p_idx_to_unit;
    @(posedge clk_i) disable iff (!rst_n) idx_valid_i |-> (32'(idx_unit) < NumUnits);
  endproperty
  assert property (p_idx_to_unit);

  property p_writes_only_when_busy;
    @(posedge clk_i) disable iff (!rst_n) y_wr_valid_o |-> !idle_o;
  endproperty
  assert property (p_writes_only_when_busy);

  property p_rows_only_when_busy;
    @(posedge clk_i) disable iff (!rst_n) spmv_valid_o != '0 |-> !idle_o;
  endproperty
  assert property (p_rows_only_when_busy);
`endif

endmodule
