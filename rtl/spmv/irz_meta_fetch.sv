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
    output irz_pkg::irz_spmv_idx_beat_t spmv_idx_o
);

  import irz_pkg::*;

  logic     spmv_start;
  logic     rowptr_busy;
  logic     colidx_busy;
  logic     rowptr_err_valid;
  logic     colidx_err_valid;
  irz_err_t rowptr_err;
  irz_err_t colidx_err;

  assign spmv_start = cmd_start_i && (cmd_i.desc.opcode == OpSpmv);

  // a row pointers
  irz_meta_rowptr u_rowptr (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .start_i       (spmv_start),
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
      .row_valid_o   (spmv_row_valid_o),
      .row_ready_i   (spmv_row_ready_i),
      .row_o         (spmv_row_o)
  );

  // a column indices for the row contexts
  irz_meta_colidx #(
      .Cfg(Cfg)
  ) u_colidx (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .start_i       (spmv_start),
      .cmd_i         (cmd_i),
      .kill_i        (kill_i),
      .busy_o        (colidx_busy),
      .err_valid_o   (colidx_err_valid),
      .err_o         (colidx_err),
      .req_valid_i   (spmv_idx_req_valid_i),
      .req_ready_o   (spmv_idx_req_ready_o),
      .req_i         (spmv_idx_req_i),
      .rd_req_valid_o(idx_rd_req_valid_o),
      .rd_req_ready_i(idx_rd_req_ready_i),
      .rd_req_o      (idx_rd_req_o),
      .rd_rsp_valid_i(idx_rd_rsp_valid_i),
      .rd_rsp_ready_o(idx_rd_rsp_ready_o),
      .rd_rsp_i      (idx_rd_rsp_i),
      .beat_valid_o  (spmv_idx_valid_o),
      .beat_ready_i  (spmv_idx_ready_i),
      .beat_o        (spmv_idx_o)
  );

  // error events, row pointers first
  assign err_valid_o = rowptr_err_valid || colidx_err_valid;
  assign err_o = rowptr_err_valid ? rowptr_err : colidx_err;
  assign idle_o = !rowptr_busy && !colidx_busy;

`ifndef SYNTHESIS
  property p_err_pulse_known;
    @(posedge clk_i) disable iff (!rst_ni) !$isunknown(
        err_valid_o
    );
  endproperty
  assert property (p_err_pulse_known);

  property p_no_row_when_idle;
    @(posedge clk_i) disable iff (!rst_ni) spmv_row_valid_o |-> !idle_o;
  endproperty
  assert property (p_no_row_when_idle);

  property p_no_idx_when_idle;
    @(posedge clk_i) disable iff (!rst_ni) spmv_idx_valid_o |-> !idle_o;
  endproperty
  assert property (p_no_idx_when_idle);
`endif

endmodule
