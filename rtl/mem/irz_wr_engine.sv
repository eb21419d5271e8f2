module irz_wr_engine #(
    parameter irz_pkg::irz_cfg_t Cfg = irz_pkg::IrzDefaultCfg,
    parameter type axi_req_t = irz_pkg::axi_wr_req_t,
    parameter type axi_rsp_t = irz_pkg::axi_wr_rsp_t,
    parameter int unsigned NumClients = irz_pkg::NumWrClients,
    parameter int unsigned BeatBufDepth = irz_wr_engine_pkg::BeatBufDepth,
    parameter int unsigned AwQueueDepth = irz_wr_engine_pkg::AwQueueDepth,
    parameter int unsigned WOutDepth = irz_wr_engine_pkg::WOutDepth,
    parameter int unsigned MergeHold = irz_wr_engine_pkg::MergeHold
) (
    input  logic                                   clk_i,
    input  logic                                   rst_ni,
    input  logic                                   cmd_start_i,
    // only the region table of the command is used
    /* verilator lint_off UNUSEDSIGNAL */
    input  irz_pkg::irz_cmd_t                      cmd_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                                   kill_i,
    output logic                                   idle_o,
    output logic                                   err_valid_o,
    output irz_pkg::irz_err_t                      err_o,
    input  logic                  [NumClients-1:0] beat_valid_i,
    output logic                  [NumClients-1:0] beat_ready_o,
    input  irz_pkg::irz_wr_beat_t                  beat_i      [    NumClients],
    input  logic                                   rec_valid_i,
    output logic                                   rec_ready_o,
    input  irz_pkg::irz_rec_req_t                  rec_i,
    output logic                                   rec_done_o,
    output logic                                   rec_err_o,
    output logic                                   rec_idle_o,
    output axi_req_t                               axi_req_o   [Cfg.NumWrPorts],
    input  axi_rsp_t                               axi_rsp_i   [Cfg.NumWrPorts]
);

  typedef irz_pkg::irz_region_t [irz_pkg::NumRegions-1:0] region_table_t;

  logic                  rst_n;
  logic                  cmd_start;
  region_table_t         region;
  logic                  kill;
  logic                  rec_in_ready;
  logic                  rec_valid;
  logic                  rec_ready;
  irz_pkg::irz_rec_req_t rec;
  logic                  core_rec_idle;

  // reset stage
  irz_rst_stage u_rst_stage (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .rst_no(rst_n)
  );

  // command boundary
  irz_cmd_reg #(
      .cmd_t(region_table_t)
  ) u_cmd_reg (
      .clk_i      (clk_i),
      .rst_ni     (rst_n),
      .cmd_start_i(cmd_start_i),
      .cmd_i      (cmd_i.region),
      .kill_i     (kill_i),
      .cmd_start_o(cmd_start),
      .cmd_o      (region),
      .kill_o     (kill)
  );

  // record boundary, never flushed because a kill never drops a record. The skid's own ready is
  // high while its flops are held in reset, so it is masked by the staged reset.
  irz_skid #(
      .T(irz_pkg::irz_rec_req_t)
  ) u_rec_skid (
      .clk_i      (clk_i),
      .rst_ni     (rst_n),
      .in_valid_i (rec_valid_i),
      .in_ready_o (rec_in_ready),
      .in_data_i  (rec_i),
      .out_valid_o(rec_valid),
      .out_ready_i(rec_ready),
      .out_data_o (rec)
  );

  // the staged reset doubles as the enable of the readies, so BREADY and the client readies rise in
  // the first cycle after reset and never while any flop behind them is still held
  irz_wr_engine_core #(
      .Cfg         (Cfg),
      .axi_req_t   (axi_req_t),
      .axi_rsp_t   (axi_rsp_t),
      .NumClients  (NumClients),
      .BeatBufDepth(BeatBufDepth),
      .AwQueueDepth(AwQueueDepth),
      .WOutDepth   (WOutDepth),
      .MergeHold   (MergeHold)
  ) u_core (
      .clk_i       (clk_i),
      .rst_ni      (rst_n),
      .active_i    (rst_n),
      .region_i    (region),
      .kill_i      (kill),
      .idle_o      (idle_o),
      .err_valid_o (err_valid_o),
      .err_o       (err_o),
      .beat_valid_i(beat_valid_i),
      .beat_ready_o(beat_ready_o),
      .beat_i      (beat_i),
      .rec_valid_i (rec_valid),
      .rec_ready_o (rec_ready),
      .rec_i       (rec),
      .rec_done_o  (rec_done_o),
      .rec_err_o   (rec_err_o),
      .rec_idle_o  (core_rec_idle),
      .axi_req_o   (axi_req_o),
      .axi_rsp_i   (axi_rsp_i)
  );

  assign rec_ready_o = rec_in_ready && rst_n;
  assign rec_idle_o  = core_rec_idle && !rec_valid;

`ifndef SYNTHESIS
  // data writes of one command have drained before the next command starts
  property p_start_when_idle;
    @(posedge clk_i) disable iff (!rst_n) cmd_start |-> idle_o && !kill;
  endproperty
  assert property (p_start_when_idle);

  for (genvar p = 0; p < Cfg.NumWrPorts; p++) begin : gen_reset_check
    property p_bready_from_first_cycle;
      @(posedge clk_i) rst_n == axi_req_o[p].b_ready;
    endproperty
    assert property (p_bready_from_first_cycle);
  end
`endif

endmodule
