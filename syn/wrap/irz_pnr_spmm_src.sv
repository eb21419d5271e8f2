module irz_pnr_spmm_src #(
    localparam irz_pkg::irz_cfg_t Cfg = irz_pkg::IrzTestCfg
) (
    input  logic                        clk_i,
    input  logic                        rst_ni,
    input  logic                        cmd_start_i,
    input  irz_pkg::irz_cmd_t           cmd_i,
    input  logic                        kill_i,
    output logic                        idle_o,
    input  logic                        row_valid_i,
    output logic                        row_ready_o,
    input  irz_pkg::irz_spmv_row_t      row_i,
    output logic                        idx_req_valid_o,
    input  logic                        idx_req_ready_i,
    output irz_pkg::irz_spmv_idx_req_t  idx_req_o,
    input  logic                        idx_valid_i,
    output logic                        idx_ready_o,
    input  irz_pkg::irz_spmv_idx_beat_t idx_i,
    output logic                        aload_valid_o,
    input  logic                        aload_ready_i,
    output irz_pkg::irz_gemm_aload_t    aload_o,
    output logic                        feed_valid_o,
    input  logic                        feed_ready_i,
    output irz_pkg::irz_gemm_feed_t     feed_o,
    output logic                        breq_valid_o,
    input  logic                        breq_ready_i,
    output irz_pkg::irz_spmm_breq_t     breq_o
);

  irz_spmm_src #(
      .Cfg(Cfg)
  ) u_spmm_src (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .cmd_start_i    (cmd_start_i),
      .cmd_i          (cmd_i),
      .kill_i         (kill_i),
      .idle_o         (idle_o),
      .row_valid_i    (row_valid_i),
      .row_ready_o    (row_ready_o),
      .row_i          (row_i),
      .idx_req_valid_o(idx_req_valid_o),
      .idx_req_ready_i(idx_req_ready_i),
      .idx_req_o      (idx_req_o),
      .idx_valid_i    (idx_valid_i),
      .idx_ready_o    (idx_ready_o),
      .idx_i          (idx_i),
      .aload_valid_o  (aload_valid_o),
      .aload_ready_i  (aload_ready_i),
      .aload_o        (aload_o),
      .feed_valid_o   (feed_valid_o),
      .feed_ready_i   (feed_ready_i),
      .feed_o         (feed_o),
      .breq_valid_o   (breq_valid_o),
      .breq_ready_i   (breq_ready_i),
      .breq_o         (breq_o)
  );

endmodule
