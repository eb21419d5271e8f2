module irz_meta_fetch #(
    parameter irz_pkg::irz_cfg_t Cfg = irz_pkg::IrzDefaultCfg
) (
    input  logic                        clk_i,
    input  logic                        rst_ni,
    input  logic                        cmd_start_i,
    input  irz_pkg::irz_cmd_t           cmd_i,
    input  logic                        kill_i,
    output logic                        idle_o,
    output logic                        err_valid_o,
    output irz_pkg::irz_err_t           err_o,
    // RdMetaRow
    output logic                        row_rd_req_valid_o,
    input  logic                        row_rd_req_ready_i,
    output irz_pkg::irz_rd_req_t        row_rd_req_o,
    input  logic                        row_rd_rsp_valid_i,
    output logic                        row_rd_rsp_ready_o,
    input  irz_pkg::irz_rd_rsp_t        row_rd_rsp_i,
    // RdMetaIdx
    output logic                        idx_rd_req_valid_o,
    input  logic                        idx_rd_req_ready_i,
    output irz_pkg::irz_rd_req_t        idx_rd_req_o,
    input  logic                        idx_rd_rsp_valid_i,
    output logic                        idx_rd_rsp_ready_o,
    input  irz_pkg::irz_rd_rsp_t        idx_rd_rsp_i,
    // spmv rows
    output logic                        spmv_row_valid_o,
    input  logic                        spmv_row_ready_i,
    output irz_pkg::irz_spmv_row_t      spmv_row_o,
    // spmv column indices
    input  logic                        spmv_idx_req_valid_i,
    output logic                        spmv_idx_req_ready_o,
    input  irz_pkg::irz_spmv_idx_req_t  spmv_idx_req_i,
    output logic                        spmv_idx_valid_o,
    input  logic                        spmv_idx_ready_i,
    output irz_pkg::irz_spmv_idx_beat_t spmv_idx_o,
    // RdMetaB
    output logic                        btab_rd_req_valid_o,
    input  logic                        btab_rd_req_ready_i,
    output irz_pkg::irz_rd_req_t        btab_rd_req_o,
    input  logic                        btab_rd_rsp_valid_i,
    output logic                        btab_rd_rsp_ready_o,
    input  irz_pkg::irz_rd_rsp_t        btab_rd_rsp_i,
    // RdMetaBWalk
    output logic                        bwalk_rd_req_valid_o,
    input  logic                        bwalk_rd_req_ready_i,
    output irz_pkg::irz_rd_req_t        bwalk_rd_req_o,
    input  logic                        bwalk_rd_rsp_valid_i,
    output logic                        bwalk_rd_rsp_ready_o,
    input  irz_pkg::irz_rd_rsp_t        bwalk_rd_rsp_i,
    // spgemm links
    output logic                        aload_valid_o,
    input  logic                        aload_ready_i,
    output irz_pkg::irz_gemm_aload_t    aload_o,
    output logic                        feed_valid_o,
    input  logic                        feed_ready_i,
    output irz_pkg::irz_gemm_feed_t     feed_o,
    output logic                        kgrp_valid_o,
    input  logic                        kgrp_ready_i,
    output irz_pkg::irz_gemm_kgrp_t     kgrp_o,
    output logic                        bcol_valid_o,
    input  logic                        bcol_ready_i,
    output irz_pkg::irz_gemm_bcol_t     bcol_o
);

  import irz_pkg::*;

  logic                             rst_n;
  logic                             start;
  irz_cmd_t                         cmd;
  logic                             kill;
  logic                             flush;

  logic                             spmv_start;
  logic                             gemm_cmd;
  logic                             gemm_q;
  logic                             rowptr_busy;
  logic                             colidx_busy;
  logic                             rowptr_err_valid;
  logic                             colidx_err_valid;
  irz_err_t                         rowptr_err;
  irz_err_t                         colidx_err;

  logic                             spmv_row_req_valid;
  irz_rd_req_t                      spmv_row_req;
  logic                             spmv_row_rsp_ready;
  logic                             spmv_idx_req_valid;
  irz_rd_req_t                      spmv_idx_req;
  logic                             spmv_idx_rsp_ready;
  logic                             idx_req_in_ready;
  logic                             idx_req_valid;
  logic                             idx_req_ready;
  irz_spmv_idx_req_t                idx_req;
  logic                             idx_beat_valid;
  logic                             idx_beat_ready;
  irz_spmv_idx_beat_t               idx_beat;
  logic                             idx_req_busy;
  logic                             idx_beat_busy;
  logic                             scan_row_req_valid;
  irz_rd_req_t                      scan_row_req;
  logic                             scan_row_rsp_ready;
  logic                             scan_idx_req_valid;
  irz_rd_req_t                      scan_idx_req;
  logic                             scan_idx_rsp_ready;

  logic                             scan_idle;
  logic                             scan_err_valid;
  irz_err_t                         scan_err;
  logic                             merge_idle;
  logic                             merge_err_valid;
  irz_err_t                         merge_err;
  logic                             plan_valid;
  logic                             plan_ready;
  irz_gemm_plan_t                   plan;
  logic                             pass_valid;
  logic                             pass_ready;
  logic               [BlkDimW-1:0] pass_base;

  // reset stage and command boundary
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
      .cmd_start_o(start),
      .cmd_o      (cmd),
      .kill_o     (kill)
  );

  assign flush = kill || start;

  // spmm takes its a rows and indices from the spmv row issue
  assign spmv_start = start && ((cmd.desc.opcode == OpSpmv) || (cmd.desc.opcode == OpSpmm));
  assign gemm_cmd = (cmd.desc.opcode == OpSpgemm) || (cmd.desc.opcode == OpSymbolic);

  // route the a metadata channels by the command latched at its start, when nothing is in flight,
  // and close the b channels outside spgemm and symbolic
  always_ff @(posedge clk_i or negedge rst_n) begin
    if (!rst_n) begin
      gemm_q <= 1'b0;
    end else if (start) begin
      gemm_q <= gemm_cmd;
    end
  end

  assign row_rd_req_valid_o = gemm_q ? scan_row_req_valid : spmv_row_req_valid;
  assign row_rd_req_o = gemm_q ? scan_row_req : spmv_row_req;
  assign row_rd_rsp_ready_o = gemm_q ? scan_row_rsp_ready : spmv_row_rsp_ready;
  assign idx_rd_req_valid_o = gemm_q ? scan_idx_req_valid : spmv_idx_req_valid;
  assign idx_rd_req_o = gemm_q ? scan_idx_req : spmv_idx_req;
  assign idx_rd_rsp_ready_o = gemm_q ? scan_idx_rsp_ready : spmv_idx_rsp_ready;

  // a row pointers
  irz_meta_rowptr u_rowptr (
      .clk_i         (clk_i),
      .rst_ni        (rst_n),
      .start_i       (spmv_start),
      .cmd_i         (cmd),
      .kill_i        (kill),
      .busy_o        (rowptr_busy),
      .err_valid_o   (rowptr_err_valid),
      .err_o         (rowptr_err),
      .rd_req_valid_o(spmv_row_req_valid),
      .rd_req_ready_i(row_rd_req_ready_i && !gemm_q),
      .rd_req_o      (spmv_row_req),
      .rd_rsp_valid_i(row_rd_rsp_valid_i && !gemm_q),
      .rd_rsp_ready_o(spmv_row_rsp_ready),
      .rd_rsp_i      (row_rd_rsp_i),
      .row_valid_o   (spmv_row_valid_o),
      .row_ready_i   (spmv_row_ready_i),
      .row_o         (spmv_row_o)
  );

  // index requests and beats are registered both ways, because the row contexts sit on one side
  // and the read engine on the other
  irz_skid_flush #(
      .T(irz_spmv_idx_req_t)
  ) u_idx_req_skid (
      .clk_i      (clk_i),
      .rst_ni     (rst_n),
      .flush_i    (flush),
      .in_valid_i (spmv_idx_req_valid_i && !start),
      .in_ready_o (idx_req_in_ready),
      .in_data_i  (spmv_idx_req_i),
      .out_valid_o(idx_req_valid),
      .out_ready_i(idx_req_ready),
      .out_data_o (idx_req)
  );

  // a column indices for the row contexts
  irz_meta_colidx #(
      .Cfg(Cfg)
  ) u_colidx (
      .clk_i         (clk_i),
      .rst_ni        (rst_n),
      .start_i       (spmv_start),
      .cmd_i         (cmd),
      .kill_i        (kill),
      .busy_o        (colidx_busy),
      .err_valid_o   (colidx_err_valid),
      .err_o         (colidx_err),
      .req_valid_i   (idx_req_valid),
      .req_ready_o   (idx_req_ready),
      .req_i         (idx_req),
      .rd_req_valid_o(spmv_idx_req_valid),
      .rd_req_ready_i(idx_rd_req_ready_i && !gemm_q),
      .rd_req_o      (spmv_idx_req),
      .rd_rsp_valid_i(idx_rd_rsp_valid_i && !gemm_q),
      .rd_rsp_ready_o(spmv_idx_rsp_ready),
      .rd_rsp_i      (idx_rd_rsp_i),
      .beat_valid_o  (idx_beat_valid),
      .beat_ready_i  (idx_beat_ready),
      .beat_o        (idx_beat)
  );

  irz_skid_flush #(
      .T(irz_spmv_idx_beat_t)
  ) u_idx_beat_skid (
      .clk_i      (clk_i),
      .rst_ni     (rst_n),
      .flush_i    (flush),
      .in_valid_i (idx_beat_valid),
      .in_ready_o (idx_beat_ready),
      .in_data_i  (idx_beat),
      .out_valid_o(spmv_idx_valid_o),
      .out_ready_i(spmv_idx_ready_i),
      .out_data_o (spmv_idx_o)
  );

  // no request is taken in the cycle of the start
  assign spmv_idx_req_ready_o = idx_req_in_ready && !start;

  assign idx_req_busy = !idx_req_in_ready || idx_req_valid;
  assign idx_beat_busy = !idx_beat_ready || spmv_idx_valid_o;

  // spgemm row scan, b row table and window former
  irz_gemm_scan #(
      .Cfg(Cfg)
  ) u_scan (
      .clk_i              (clk_i),
      .rst_ni             (rst_n),
      .cmd_start_i        (start),
      .cmd_i              (cmd),
      .kill_i             (kill),
      .idle_o             (scan_idle),
      .err_valid_o        (scan_err_valid),
      .err_o              (scan_err),
      .row_rd_req_valid_o (scan_row_req_valid),
      .row_rd_req_ready_i (row_rd_req_ready_i && gemm_q),
      .row_rd_req_o       (scan_row_req),
      .row_rd_rsp_valid_i (row_rd_rsp_valid_i && gemm_q),
      .row_rd_rsp_ready_o (scan_row_rsp_ready),
      .row_rd_rsp_i       (row_rd_rsp_i),
      .idx_rd_req_valid_o (scan_idx_req_valid),
      .idx_rd_req_ready_i (idx_rd_req_ready_i && gemm_q),
      .idx_rd_req_o       (scan_idx_req),
      .idx_rd_rsp_valid_i (idx_rd_rsp_valid_i && gemm_q),
      .idx_rd_rsp_ready_o (scan_idx_rsp_ready),
      .idx_rd_rsp_i       (idx_rd_rsp_i),
      .btab_rd_req_valid_o(btab_rd_req_valid_o),
      .btab_rd_req_ready_i(btab_rd_req_ready_i && gemm_q),
      .btab_rd_req_o      (btab_rd_req_o),
      .btab_rd_rsp_valid_i(btab_rd_rsp_valid_i && gemm_q),
      .btab_rd_rsp_ready_o(btab_rd_rsp_ready_o),
      .btab_rd_rsp_i      (btab_rd_rsp_i),
      .plan_valid_o       (plan_valid),
      .plan_ready_i       (plan_ready),
      .plan_o             (plan),
      .pass_valid_i       (pass_valid),
      .pass_ready_o       (pass_ready),
      .pass_base_i        (pass_base)
  );

  // k-merge and b index walk
  irz_gemm_merge #(
      .Cfg(Cfg)
  ) u_merge (
      .clk_i               (clk_i),
      .rst_ni              (rst_n),
      .cmd_start_i         (start),
      .cmd_i               (cmd),
      .kill_i              (kill),
      .idle_o              (merge_idle),
      .err_valid_o         (merge_err_valid),
      .err_o               (merge_err),
      .plan_valid_i        (plan_valid),
      .plan_ready_o        (plan_ready),
      .plan_i              (plan),
      .bwalk_rd_req_valid_o(bwalk_rd_req_valid_o),
      .bwalk_rd_req_ready_i(bwalk_rd_req_ready_i && gemm_q),
      .bwalk_rd_req_o      (bwalk_rd_req_o),
      .bwalk_rd_rsp_valid_i(bwalk_rd_rsp_valid_i && gemm_q),
      .bwalk_rd_rsp_ready_o(bwalk_rd_rsp_ready_o),
      .bwalk_rd_rsp_i      (bwalk_rd_rsp_i),
      .aload_valid_o       (aload_valid_o),
      .aload_ready_i       (aload_ready_i),
      .aload_o             (aload_o),
      .feed_valid_o        (feed_valid_o),
      .feed_ready_i        (feed_ready_i),
      .feed_o              (feed_o),
      .kgrp_valid_o        (kgrp_valid_o),
      .kgrp_ready_i        (kgrp_ready_i),
      .kgrp_o              (kgrp_o),
      .bcol_valid_o        (bcol_valid_o),
      .bcol_ready_i        (bcol_ready_i),
      .bcol_o              (bcol_o),
      .pass_valid_o        (pass_valid),
      .pass_ready_i        (pass_ready),
      .pass_base_o         (pass_base)
  );

  // error events, spmv row pointers first
  always_comb begin
    err_valid_o = rowptr_err_valid || colidx_err_valid || scan_err_valid || merge_err_valid;
    err_o = merge_err;
    if (rowptr_err_valid) begin
      err_o = rowptr_err;
    end else if (colidx_err_valid) begin
      err_o = colidx_err;
    end else if (scan_err_valid) begin
      err_o = scan_err;
    end
  end

  assign idle_o = !rowptr_busy && !colidx_busy && !idx_req_busy && !idx_beat_busy && scan_idle &&
      merge_idle;

`ifndef SYNTHESIS
  property p_err_pulse_known;
    @(posedge clk_i) disable iff (!rst_n) !$isunknown(
        err_valid_o
    );
  endproperty
  assert property (p_err_pulse_known);

  property p_no_row_when_idle;
    @(posedge clk_i) disable iff (!rst_n) spmv_row_valid_o |-> !idle_o;
  endproperty
  assert property (p_no_row_when_idle);

  property p_no_idx_when_idle;
    @(posedge clk_i) disable iff (!rst_n) spmv_idx_valid_o |-> !idle_o;
  endproperty
  assert property (p_no_idx_when_idle);

  property p_no_spmv_traffic_in_gemm;
    @(posedge clk_i) disable iff (!rst_n) gemm_q |-> !spmv_row_req_valid && !spmv_idx_req_valid;
  endproperty
  assert property (p_no_spmv_traffic_in_gemm);

  property p_no_gemm_traffic_in_spmv;
    @(posedge clk_i) disable iff (!rst_n) !gemm_q |-> !scan_row_req_valid && !scan_idx_req_valid;
  endproperty
  assert property (p_no_gemm_traffic_in_spmv);
`endif

endmodule
