module irz_convert #(
    parameter irz_pkg::irz_cfg_t Cfg = irz_pkg::IrzDefaultCfg
) (
    input  logic                         clk_i,
    input  logic                         rst_ni,
    input  logic                         cmd_start_i,
    input  irz_pkg::irz_cmd_t            cmd_i,
    input  logic                         kill_i,
    output logic                         idle_o,
    output logic                         err_valid_o,
    output irz_pkg::irz_err_t            err_o,
    // RdConvert0, RdConvert1
    output logic                  [ 1:0] rd_req_valid_o,
    input  logic                  [ 1:0] rd_req_ready_i,
    output irz_pkg::irz_rd_req_t         rd_req_o      [2],
    input  logic                  [ 1:0] rd_rsp_valid_i,
    output logic                  [ 1:0] rd_rsp_ready_o,
    input  irz_pkg::irz_rd_rsp_t         rd_rsp_i      [2],
    // WrConvert0 for write port 0, WrConvert1 for port 1
    output logic                  [ 1:0] wr_valid_o,
    input  logic                  [ 1:0] wr_ready_i,
    output irz_pkg::irz_wr_beat_t        wr_o          [2],
    output logic                  [63:0] count_o,
    output logic                         cap_overflow_o
);

  import irz_pkg::*;

  typedef enum logic {
    DirToBcsr = 1'b0,
    DirToCsr  = 1'b1
  } direction_e;

  localparam int unsigned Directions = 2;

  logic                          rst_n;
  logic                          cmd_start;
  irz_cmd_t                      cmd;
  logic                          kill;
  logic                          is_convert;
  direction_e                    start_direction;
  direction_e                    direction;
  logic         [Directions-1:0] start;
  logic         [Directions-1:0] idle;
  logic         [Directions-1:0] err_valid;
  irz_err_t                      err             [Directions];
  logic         [           1:0] rd_req_valid    [Directions];
  irz_rd_req_t                   rd_req          [Directions] [2];
  logic         [           1:0] rd_rsp_ready    [Directions];
  logic         [           1:0] wr_valid        [Directions];
  irz_wr_beat_t                  wr              [Directions] [2];
  logic         [          63:0] count           [Directions];
  logic         [Directions-1:0] cap_overflow;

  // reset stage
  irz_rst_stage u_rst_stage (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .rst_no(rst_n)
  );

  // command boundary
  irz_cmd_reg u_cmd_reg (
      .clk_i      (clk_i),
      .rst_ni     (rst_n),
      .cmd_start_i(cmd_start_i),
      .cmd_i      (cmd_i),
      .kill_i     (kill_i),
      .cmd_start_o(cmd_start),
      .cmd_o      (cmd),
      .kill_o     (kill)
  );

  assign is_convert = (irz_opcode_e'(cmd.desc.opcode) == OpConvert);
  assign start_direction = direction_e'(cmd.desc.flags[FlagToCsrBit]);
  assign start[DirToBcsr] = cmd_start && is_convert && (start_direction == DirToBcsr);
  assign start[DirToCsr] = cmd_start && is_convert && (start_direction == DirToCsr);

  // output select, kept from the last convert start
  always_ff @(posedge clk_i or negedge rst_n) begin
    if (!rst_n) begin
      direction <= DirToBcsr;
    end else if (cmd_start && is_convert) begin
      direction <= start_direction;
    end
  end

  irz_convert_bcsr #(
      .Cfg(Cfg)
  ) u_bcsr (
      .clk_i         (clk_i),
      .rst_ni        (rst_n),
      .cmd_start_i   (start[DirToBcsr]),
      .cmd_i         (cmd),
      .kill_i        (kill),
      .idle_o        (idle[DirToBcsr]),
      .err_valid_o   (err_valid[DirToBcsr]),
      .err_o         (err[DirToBcsr]),
      .rd_req_valid_o(rd_req_valid[DirToBcsr]),
      .rd_req_ready_i(rd_req_ready_i & {2{direction == DirToBcsr}}),
      .rd_req_o      (rd_req[DirToBcsr]),
      .rd_rsp_valid_i(rd_rsp_valid_i & {2{direction == DirToBcsr}}),
      .rd_rsp_ready_o(rd_rsp_ready[DirToBcsr]),
      .rd_rsp_i      (rd_rsp_i),
      .wr_valid_o    (wr_valid[DirToBcsr]),
      .wr_ready_i    (wr_ready_i & {2{direction == DirToBcsr}}),
      .wr_o          (wr[DirToBcsr]),
      .count_o       (count[DirToBcsr]),
      .cap_overflow_o(cap_overflow[DirToBcsr])
  );

  irz_convert_csr #(
      .Cfg(Cfg)
  ) u_csr (
      .clk_i         (clk_i),
      .rst_ni        (rst_n),
      .cmd_start_i   (start[DirToCsr]),
      .cmd_i         (cmd),
      .kill_i        (kill),
      .idle_o        (idle[DirToCsr]),
      .err_valid_o   (err_valid[DirToCsr]),
      .err_o         (err[DirToCsr]),
      .rd_req_valid_o(rd_req_valid[DirToCsr]),
      .rd_req_ready_i(rd_req_ready_i & {2{direction == DirToCsr}}),
      .rd_req_o      (rd_req[DirToCsr]),
      .rd_rsp_valid_i(rd_rsp_valid_i & {2{direction == DirToCsr}}),
      .rd_rsp_ready_o(rd_rsp_ready[DirToCsr]),
      .rd_rsp_i      (rd_rsp_i),
      .wr_valid_o    (wr_valid[DirToCsr]),
      .wr_ready_i    (wr_ready_i & {2{direction == DirToCsr}}),
      .wr_o          (wr[DirToCsr]),
      .count_o       (count[DirToCsr]),
      .cap_overflow_o(cap_overflow[DirToCsr])
  );

  // outputs of the selected direction
  assign idle_o = &idle;
  assign err_valid_o = err_valid[direction];
  assign err_o = err[direction];
  assign rd_req_valid_o = rd_req_valid[direction];
  assign rd_req_o = rd_req[direction];
  assign rd_rsp_ready_o = rd_rsp_ready[direction];
  assign wr_valid_o = wr_valid[direction];
  assign wr_o = wr[direction];
  assign count_o = count[direction];
  assign cap_overflow_o = cap_overflow[direction];

`ifndef SYNTHESIS
  // the other direction never drives a valid
  other_quiet_a :
  assert property (@(posedge clk_i) disable iff (!rst_n)
      (rd_req_valid[!direction] == '0) && (wr_valid[!direction] == '0) && !err_valid[!direction]);
  one_direction_busy_a :
  assert property (@(posedge clk_i) disable iff (!rst_n) idle[DirToBcsr] || idle[DirToCsr]);
`endif

endmodule
