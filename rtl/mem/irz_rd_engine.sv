module irz_rd_engine #(
    parameter irz_pkg::irz_cfg_t Cfg = irz_pkg::IrzDefaultCfg,
    parameter type axi_req_t = irz_pkg::axi_rd_req_t,
    parameter type axi_rsp_t = irz_pkg::axi_rd_rsp_t,
    parameter int unsigned NumClients = irz_pkg::NumRdClients,
    parameter int unsigned ClientOutDepth = 3
) (
    input  logic                                  clk_i,
    input  logic                                  rst_ni,
    input  logic                                  kill_i,
    output logic                                  idle_o,
    output logic                                  err_valid_o,
    output irz_pkg::irz_err_t                     err_o,
    input  logic                 [NumClients-1:0] req_valid_i,
    output logic                 [NumClients-1:0] req_ready_o,
    input  irz_pkg::irz_rd_req_t                  req_i      [    NumClients],
    output logic                 [NumClients-1:0] rsp_valid_o,
    input  logic                 [NumClients-1:0] rsp_ready_i,
    output irz_pkg::irz_rd_rsp_t                  rsp_o      [    NumClients],
    output axi_req_t                              axi_req_o  [Cfg.NumRdPorts],
    input  axi_rsp_t                              axi_rsp_i  [Cfg.NumRdPorts]
);

  logic rst_n;
  logic kill_q;

  // reset stage
  irz_rst_stage u_rst_stage (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .rst_no(rst_n)
  );

  // kill boundary
  always_ff @(posedge clk_i or negedge rst_n) begin
    if (!rst_n) begin
      kill_q <= 1'b0;
    end else begin
      kill_q <= kill_i;
    end
  end

  // the staged reset doubles as the enable of RREADY and the client readies, so they rise in the
  // first cycle after reset and never while any flop behind them is still held
  irz_rd_engine_core #(
      .Cfg           (Cfg),
      .axi_req_t     (axi_req_t),
      .axi_rsp_t     (axi_rsp_t),
      .NumClients    (NumClients),
      .ClientOutDepth(ClientOutDepth)
  ) u_core (
      .clk_i      (clk_i),
      .rst_ni     (rst_n),
      .active_i   (rst_n),
      .kill_i     (kill_q),
      .idle_o     (idle_o),
      .err_valid_o(err_valid_o),
      .err_o      (err_o),
      .req_valid_i(req_valid_i),
      .req_ready_o(req_ready_o),
      .req_i      (req_i),
      .rsp_valid_o(rsp_valid_o),
      .rsp_ready_i(rsp_ready_i),
      .rsp_o      (rsp_o),
      .axi_req_o  (axi_req_o),
      .axi_rsp_i  (axi_rsp_i)
  );

`ifndef SYNTHESIS
  for (genvar p = 0; p < Cfg.NumRdPorts; p++) begin : gen_reset_check
    property p_rready_from_first_cycle;
      @(posedge clk_i) rst_n == axi_req_o[p].r_ready;
    endproperty
    assert property (p_rready_from_first_cycle);
  end
`endif

endmodule
