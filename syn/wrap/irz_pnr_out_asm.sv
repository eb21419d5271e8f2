module irz_pnr_out_asm #(
    localparam irz_pkg::irz_cfg_t Cfg = irz_pkg::IrzTestCfg
) (
    input  logic                           clk_i,
    input  logic                           rst_ni,
    input  logic                           cmd_start_i,
    input  irz_pkg::irz_cmd_t              cmd_i,
    input  logic                           kill_i,
    output logic                           idle_o,
    input  logic                           cblk_valid_i,
    output logic                           cblk_ready_o,
    input  irz_pkg::irz_gemm_cblk_t        cblk_i,
    output logic                           wr_valid_o,
    input  logic                           wr_ready_i,
    output irz_pkg::irz_wr_beat_t          wr_o,
    output logic                    [63:0] count_o,
    output logic                           cap_overflow_o
);

  irz_out_asm #(
      .Cfg(Cfg)
  ) u_out_asm (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .cmd_start_i   (cmd_start_i),
      .cmd_i         (cmd_i),
      .kill_i        (kill_i),
      .idle_o        (idle_o),
      .cblk_valid_i  (cblk_valid_i),
      .cblk_ready_o  (cblk_ready_o),
      .cblk_i        (cblk_i),
      .wr_valid_o    (wr_valid_o),
      .wr_ready_i    (wr_ready_i),
      .wr_o          (wr_o),
      .count_o       (count_o),
      .cap_overflow_o(cap_overflow_o)
  );

endmodule
