module irz_pnr_wr_engine #(
    localparam irz_pkg::irz_cfg_t Cfg = irz_pkg::IrzTestCfg
) (
    input  logic                                              clk_i,
    input  logic                                              rst_ni,
    input  logic                                              cmd_start_i,
    input  irz_pkg::irz_cmd_t                                 cmd_i,
    input  logic                                              kill_i,
    output logic                                              idle_o,
    output logic                                              err_valid_o,
    output irz_pkg::irz_err_t                                 err_o,
    input  logic                  [irz_pkg::NumWrClients-1:0] beat_valid_i,
    output logic                  [irz_pkg::NumWrClients-1:0] beat_ready_o,
    input  irz_pkg::irz_wr_beat_t                             beat_i      [irz_pkg::NumWrClients],
    input  logic                                              rec_valid_i,
    output logic                                              rec_ready_o,
    input  irz_pkg::irz_rec_req_t                             rec_i,
    output logic                                              rec_done_o,
    output logic                                              rec_err_o,
    output logic                                              rec_idle_o,
    output irz_pkg::axi_wr_req_t                              axi_req_o   [       Cfg.NumWrPorts],
    input  irz_pkg::axi_wr_rsp_t                              axi_rsp_i   [       Cfg.NumWrPorts]
);

  irz_wr_engine #(
      .Cfg(Cfg)
  ) u_wr_engine (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .cmd_start_i (cmd_start_i),
      .cmd_i       (cmd_i),
      .kill_i      (kill_i),
      .idle_o      (idle_o),
      .err_valid_o (err_valid_o),
      .err_o       (err_o),
      .beat_valid_i(beat_valid_i),
      .beat_ready_o(beat_ready_o),
      .beat_i      (beat_i),
      .rec_valid_i (rec_valid_i),
      .rec_ready_o (rec_ready_o),
      .rec_i       (rec_i),
      .rec_done_o  (rec_done_o),
      .rec_err_o   (rec_err_o),
      .rec_idle_o  (rec_idle_o),
      .axi_req_o   (axi_req_o),
      .axi_rsp_i   (axi_rsp_i)
  );

endmodule
