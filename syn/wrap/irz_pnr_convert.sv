module irz_pnr_convert #(
    localparam irz_pkg::irz_cfg_t Cfg = irz_pkg::IrzTestCfg
) (
    input  logic                         clk_i,
    input  logic                         rst_ni,
    input  logic                         cmd_start_i,
    input  irz_pkg::irz_cmd_t            cmd_i,
    input  logic                         kill_i,
    output logic                         idle_o,
    output logic                         err_valid_o,
    output irz_pkg::irz_err_t            err_o,
    output logic                  [ 1:0] rd_req_valid_o,
    input  logic                  [ 1:0] rd_req_ready_i,
    output irz_pkg::irz_rd_req_t         rd_req_o      [2],
    input  logic                  [ 1:0] rd_rsp_valid_i,
    output logic                  [ 1:0] rd_rsp_ready_o,
    input  irz_pkg::irz_rd_rsp_t         rd_rsp_i      [2],
    output logic                  [ 1:0] wr_valid_o,
    input  logic                  [ 1:0] wr_ready_i,
    output irz_pkg::irz_wr_beat_t        wr_o          [2],
    output logic                  [63:0] count_o,
    output logic                         cap_overflow_o
);

  irz_convert #(
      .Cfg(Cfg)
  ) u_convert (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .cmd_start_i   (cmd_start_i),
      .cmd_i         (cmd_i),
      .kill_i        (kill_i),
      .idle_o        (idle_o),
      .err_valid_o   (err_valid_o),
      .err_o         (err_o),
      .rd_req_valid_o(rd_req_valid_o),
      .rd_req_ready_i(rd_req_ready_i),
      .rd_req_o      (rd_req_o),
      .rd_rsp_valid_i(rd_rsp_valid_i),
      .rd_rsp_ready_o(rd_rsp_ready_o),
      .rd_rsp_i      (rd_rsp_i),
      .wr_valid_o    (wr_valid_o),
      .wr_ready_i    (wr_ready_i),
      .wr_o          (wr_o),
      .count_o       (count_o),
      .cap_overflow_o(cap_overflow_o)
  );

endmodule
