module irz_pnr_rd_engine_port #(
    localparam irz_pkg::irz_cfg_t Cfg = irz_pkg::IrzTestCfg,
    localparam int unsigned NumClients = irz_pkg::NumRdClients,
    localparam int unsigned NumIds = Cfg.RdIds,
    localparam int unsigned IdW = $clog2(Cfg.RdIds),
    localparam int unsigned NumSlots = Cfg.RdIds,
    localparam int unsigned SlotW = $clog2(Cfg.RdIds),
    localparam int unsigned ClientW = $clog2(NumClients),
    localparam int unsigned NumBanks = irz_pkg::MaxBurstBeats,
    localparam int unsigned BeatW = $clog2(irz_pkg::MaxBurstBeats)
) (
    input  logic                                  clk_i,
    input  logic                                  rst_ni,
    input  logic                                  active_i,
    input  logic                                  kill_i,
    output logic                                  busy_o,
    input  logic                 [NumClients-1:0] issue_valid_i,
    input  irz_pkg::irz_rd_req_t                  issue_req_i  [NumClients],
    output logic                 [NumClients-1:0] issue_grant_o,
    output logic                 [     SlotW-1:0] issue_slot_o,
    output logic                 [       IdW-1:0] issue_id_o,
    input  logic                 [NumClients-1:0] fetch_valid_i,
    input  logic                 [     BeatW-1:0] fetch_beat_i [NumClients],
    input  logic                 [     SlotW-1:0] fetch_slot_i [NumClients],
    input  logic                 [NumClients-1:0] fetch_last_i,
    output logic                 [NumClients-1:0] fetch_grant_o,
    output irz_pkg::axi_data_t                    bank_rdata_o [  NumBanks],
    output logic                 [  NumSlots-1:0] done_o,
    output logic                 [  NumSlots-1:0] fail_o,
    output logic                                  err_valid_o,
    output irz_pkg::axi_addr_t                    err_addr_o,
    output irz_pkg::axi_rd_req_t                  axi_req_o,
    input  irz_pkg::axi_rd_rsp_t                  axi_rsp_i
);

  irz_rd_engine_port #(
      .Cfg(Cfg)
  ) u_rd_engine_port (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .active_i(active_i),
      .kill_i(kill_i),
      .busy_o(busy_o),
      .issue_valid_i(issue_valid_i),
      .issue_req_i(issue_req_i),
      .issue_grant_o(issue_grant_o),
      .issue_slot_o(issue_slot_o),
      .issue_id_o(issue_id_o),
      .fetch_valid_i(fetch_valid_i),
      .fetch_beat_i(fetch_beat_i),
      .fetch_slot_i(fetch_slot_i),
      .fetch_last_i(fetch_last_i),
      .fetch_grant_o(fetch_grant_o),
      .bank_rdata_o(bank_rdata_o),
      .done_o(done_o),
      .fail_o(fail_o),
      .err_valid_o(err_valid_o),
      .err_addr_o(err_addr_o),
      .axi_req_o(axi_req_o),
      .axi_rsp_i(axi_rsp_i)
  );

endmodule
