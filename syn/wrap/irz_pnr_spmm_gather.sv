module irz_pnr_spmm_gather #(
    localparam irz_pkg::irz_cfg_t Cfg = irz_pkg::IrzTestCfg
) (
    input  logic                          clk_i,
    input  logic                          rst_ni,
    input  logic                          cmd_start_i,
    input  irz_pkg::irz_cmd_t             cmd_i,
    input  logic                          kill_i,
    output logic                          idle_o,
    input  logic                          breq_valid_i,
    output logic                          breq_ready_o,
    input  irz_pkg::irz_spmm_breq_t       breq_i,
    output logic                    [3:0] rd_req_valid_o,
    input  logic                    [3:0] rd_req_ready_i,
    output irz_pkg::irz_rd_req_t          rd_req_o      [4],
    input  logic                    [3:0] rd_rsp_valid_i,
    output logic                    [3:0] rd_rsp_ready_o,
    input  irz_pkg::irz_rd_rsp_t          rd_rsp_i      [4],
    output logic                          bblk_valid_o,
    input  logic                          bblk_ready_i,
    output irz_pkg::irz_gemm_bblk_t       bblk_o
);

  irz_spmm_gather #(
      .Cfg(Cfg)
  ) u_spmm_gather (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .cmd_start_i   (cmd_start_i),
      .cmd_i         (cmd_i),
      .kill_i        (kill_i),
      .idle_o        (idle_o),
      .breq_valid_i  (breq_valid_i),
      .breq_ready_o  (breq_ready_o),
      .breq_i        (breq_i),
      .rd_req_valid_o(rd_req_valid_o),
      .rd_req_ready_i(rd_req_ready_i),
      .rd_req_o      (rd_req_o),
      .rd_rsp_valid_i(rd_rsp_valid_i),
      .rd_rsp_ready_o(rd_rsp_ready_o),
      .rd_rsp_i      (rd_rsp_i),
      .bblk_valid_o  (bblk_valid_o),
      .bblk_ready_i  (bblk_ready_i),
      .bblk_o        (bblk_o)
  );

endmodule
