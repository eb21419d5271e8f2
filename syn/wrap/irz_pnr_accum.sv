module irz_pnr_accum #(
    localparam irz_pkg::irz_cfg_t Cfg = irz_pkg::IrzTestCfg
) (
    input  logic                                             clk_i,
    input  logic                                             rst_ni,
    input  logic                                             cmd_start_i,
    input  irz_pkg::irz_cmd_t                                cmd_i,
    input  logic                                             kill_i,
    output logic                                             idle_o,
    input  logic                                             wctl_valid_i,
    output logic                                             wctl_ready_o,
    input  irz_pkg::irz_gemm_wctl_t                          wctl_i,
    input  logic                    [      Cfg.NumUnits-1:0] acc_req_valid_i,
    output logic                    [      Cfg.NumUnits-1:0] acc_req_ready_o,
    input  irz_pkg::irz_blk_tag_t                            acc_req_tag_i  [Cfg.NumUnits],
    output logic                    [irz_pkg::AccBlockW-1:0] acc_sum_o      [Cfg.NumUnits],
    input  logic                    [      Cfg.NumUnits-1:0] acc_res_valid_i,
    input  irz_pkg::irz_blk_sum_t                            acc_res_i      [Cfg.NumUnits],
    output logic                                             cblk_valid_o,
    input  logic                                             cblk_ready_i,
    output irz_pkg::irz_gemm_cblk_t                          cblk_o
);

  irz_accum #(
      .Cfg(Cfg)
  ) u_accum (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .cmd_start_i    (cmd_start_i),
      .cmd_i          (cmd_i),
      .kill_i         (kill_i),
      .idle_o         (idle_o),
      .wctl_valid_i   (wctl_valid_i),
      .wctl_ready_o   (wctl_ready_o),
      .wctl_i         (wctl_i),
      .acc_req_valid_i(acc_req_valid_i),
      .acc_req_ready_o(acc_req_ready_o),
      .acc_req_tag_i  (acc_req_tag_i),
      .acc_sum_o      (acc_sum_o),
      .acc_res_valid_i(acc_res_valid_i),
      .acc_res_i      (acc_res_i),
      .cblk_valid_o   (cblk_valid_o),
      .cblk_ready_i   (cblk_ready_i),
      .cblk_o         (cblk_o)
  );

endmodule
