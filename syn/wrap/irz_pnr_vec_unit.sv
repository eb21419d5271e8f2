module irz_pnr_vec_unit #(
    localparam irz_pkg::irz_cfg_t Cfg = irz_pkg::IrzTestCfg
) (
    input  logic                         clk_i,
    input  logic                         rst_ni,
    input  logic                         cmd_start_i,
    input  irz_pkg::irz_cmd_t            cmd_i,
    input  logic                         kill_i,
    output logic                         idle_o,
    output logic                         flag_invalid_o,
    output logic                         flag_overflow_o,
    output logic                  [ 1:0] rd_req_valid_o,
    input  logic                  [ 1:0] rd_req_ready_i,
    output irz_pkg::irz_rd_req_t         rd_req_o       [2],
    input  logic                  [ 1:0] rd_rsp_valid_i,
    output logic                  [ 1:0] rd_rsp_ready_o,
    input  irz_pkg::irz_rd_rsp_t         rd_rsp_i       [2],
    output logic                         wr_valid_o,
    input  logic                         wr_ready_i,
    output irz_pkg::irz_wr_beat_t        wr_o,
    output logic                  [63:0] result_o
);

  irz_vec_unit #(
      .Cfg(Cfg)
  ) u_vec_unit (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .cmd_start_i    (cmd_start_i),
      .cmd_i          (cmd_i),
      .kill_i         (kill_i),
      .idle_o         (idle_o),
      .flag_invalid_o (flag_invalid_o),
      .flag_overflow_o(flag_overflow_o),
      .rd_req_valid_o (rd_req_valid_o),
      .rd_req_ready_i (rd_req_ready_i),
      .rd_req_o       (rd_req_o),
      .rd_rsp_valid_i (rd_rsp_valid_i),
      .rd_rsp_ready_o (rd_rsp_ready_o),
      .rd_rsp_i       (rd_rsp_i),
      .wr_valid_o     (wr_valid_o),
      .wr_ready_i     (wr_ready_i),
      .wr_o           (wr_o),
      .result_o       (result_o)
  );

endmodule
