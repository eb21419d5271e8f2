module irz_pnr_cmd_proc
  import irz_cmd_pkg::*;
#(
    localparam irz_pkg::irz_cfg_t Cfg = irz_pkg::IrzTestCfg,
    localparam int unsigned NumErrSources = 4
) (
    input  logic                                      clk_i,
    input  logic                                      rst_ni,
    input  irz_pkg::apb_req_t                         apb_req_i,
    output irz_pkg::apb_rsp_t                         apb_rsp_o,
    output logic                                      irq_o,
    output logic                                      cmd_start_o,
    output irz_pkg::irz_cmd_t                         cmd_o,
    output logic                                      kill_o,
    input  logic                                      units_idle_i,
    input  logic                  [NumErrSources-1:0] err_valid_i,
    input  irz_pkg::irz_err_t                         err_i          [NumErrSources],
    input  logic                                      flag_invalid_i,
    input  logic                                      flag_overflow_i,
    input  logic                  [             63:0] count_i,
    input  logic                  [             63:0] result_i,
    input  logic                                      cap_overflow_i,
    input  logic                  [              2:0] perf_busy_i,
    output logic                                      rec_valid_o,
    input  logic                                      rec_ready_i,
    output irz_pkg::irz_rec_req_t                     rec_o,
    input  logic                                      rec_done_i,
    input  logic                                      rec_err_i
);

  irz_cmd_proc #(
      .Cfg(Cfg)
  ) u_cmd_proc (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .apb_req_i      (apb_req_i),
      .apb_rsp_o      (apb_rsp_o),
      .irq_o          (irq_o),
      .cmd_start_o    (cmd_start_o),
      .cmd_o          (cmd_o),
      .kill_o         (kill_o),
      .units_idle_i   (units_idle_i),
      .err_valid_i    (err_valid_i),
      .err_i          (err_i),
      .flag_invalid_i (flag_invalid_i),
      .flag_overflow_i(flag_overflow_i),
      .count_i        (count_i),
      .result_i       (result_i),
      .cap_overflow_i (cap_overflow_i),
      .perf_busy_i    (perf_busy_i),
      .rec_valid_o    (rec_valid_o),
      .rec_ready_i    (rec_ready_i),
      .rec_o          (rec_o),
      .rec_done_i     (rec_done_i),
      .rec_err_i      (rec_err_i)
  );

endmodule
