module irz_rd_engine #(
    parameter irz_pkg::irz_cfg_t Cfg = irz_pkg::IrzDefaultCfg,
    parameter type axi_req_t = irz_pkg::axi_rd_req_t,
    parameter type axi_rsp_t = irz_pkg::axi_rd_rsp_t,
    parameter int unsigned NumClients = irz_pkg::NumRdClients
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

  localparam int unsigned NumPorts = Cfg.NumRdPorts;
  localparam int unsigned PortW = $clog2(Cfg.NumRdPorts);
  localparam int unsigned NumIds = Cfg.RdIds;
  localparam int unsigned IdW = $clog2(Cfg.RdIds);
  localparam int unsigned NumBanks = irz_pkg::MaxBurstBeats;
  localparam int unsigned BeatW = $clog2(irz_pkg::MaxBurstBeats);

  logic                                  active_q;

  // client side
  logic                 [NumClients-1:0] client_busy;
  logic                 [NumClients-1:0] issue_valid;
  logic                 [     PortW-1:0] issue_port      [NumClients];
  irz_pkg::irz_rd_req_t                  issue_req       [NumClients];
  logic                 [NumClients-1:0] issue_grant;
  logic                 [       IdW-1:0] issue_id        [NumClients];
  logic                 [NumClients-1:0] fetch_valid;
  logic                 [     PortW-1:0] fetch_port      [NumClients];
  logic                 [     BeatW-1:0] fetch_beat      [NumClients];
  logic                 [       IdW-1:0] fetch_id        [NumClients];
  logic                 [NumClients-1:0] fetch_last;
  logic                 [NumClients-1:0] fetch_grant;

  // port side
  logic                 [  NumPorts-1:0] port_busy;
  logic                 [NumClients-1:0] port_issue_valid[  NumPorts];
  logic                 [NumClients-1:0] port_issue_grant[  NumPorts];
  logic                 [       IdW-1:0] port_issue_id   [  NumPorts];
  logic                 [NumClients-1:0] port_fetch_valid[  NumPorts];
  logic                 [NumClients-1:0] port_fetch_grant[  NumPorts];
  irz_pkg::axi_data_t                    bank_rdata      [  NumPorts] [NumBanks];
  logic                 [    NumIds-1:0] done            [  NumPorts];
  logic                 [    NumIds-1:0] fail            [  NumPorts];
  logic                 [  NumPorts-1:0] port_err_valid;
  irz_pkg::axi_addr_t                    port_err_addr   [  NumPorts];

  logic                                  err_valid_q;
  irz_pkg::irz_err_t                     err_q;

  // ready outputs stay low until the cycle after reset is released.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      active_q <= 1'b0;
    end else begin
      active_q <= 1'b1;
    end
  end

  // clients
  for (genvar c = 0; c < NumClients; c++) begin : gen_client
    irz_rd_engine_client #(
        .Cfg   (Cfg),
        .Client(c)
    ) u_client (
        .clk_i        (clk_i),
        .rst_ni       (rst_ni),
        .active_i     (active_q),
        .kill_i       (kill_i),
        .busy_o       (client_busy[c]),
        .req_valid_i  (req_valid_i[c]),
        .req_ready_o  (req_ready_o[c]),
        .req_i        (req_i[c]),
        .rsp_valid_o  (rsp_valid_o[c]),
        .rsp_ready_i  (rsp_ready_i[c]),
        .rsp_o        (rsp_o[c]),
        .issue_valid_o(issue_valid[c]),
        .issue_port_o (issue_port[c]),
        .issue_req_o  (issue_req[c]),
        .issue_grant_i(issue_grant[c]),
        .issue_id_i   (issue_id[c]),
        .fetch_valid_o(fetch_valid[c]),
        .fetch_port_o (fetch_port[c]),
        .fetch_beat_o (fetch_beat[c]),
        .fetch_id_o   (fetch_id[c]),
        .fetch_last_o (fetch_last[c]),
        .fetch_grant_i(fetch_grant[c]),
        .done_i       (done),
        .fail_i       (fail),
        .bank_rdata_i (bank_rdata)
    );

    assign issue_grant[c] = port_issue_grant[issue_port[c]][c];
    assign issue_id[c] = port_issue_id[issue_port[c]];
    assign fetch_grant[c] = port_fetch_grant[fetch_port[c]][c];
  end

  // ports
  for (genvar p = 0; p < NumPorts; p++) begin : gen_port
    always_comb begin
      for (int c = 0; c < NumClients; c++) begin
        port_issue_valid[p][c] = issue_valid[c] && (issue_port[c] == PortW'(p));
        port_fetch_valid[p][c] = fetch_valid[c] && (fetch_port[c] == PortW'(p));
      end
    end

    irz_rd_engine_port #(
        .Cfg       (Cfg),
        .axi_req_t (axi_req_t),
        .axi_rsp_t (axi_rsp_t),
        .NumClients(NumClients)
    ) u_port (
        .clk_i        (clk_i),
        .rst_ni       (rst_ni),
        .active_i     (active_q),
        .kill_i       (kill_i),
        .busy_o       (port_busy[p]),
        .issue_valid_i(port_issue_valid[p]),
        .issue_req_i  (issue_req),
        .issue_grant_o(port_issue_grant[p]),
        .issue_id_o   (port_issue_id[p]),
        .fetch_valid_i(port_fetch_valid[p]),
        .fetch_beat_i (fetch_beat),
        .fetch_id_i   (fetch_id),
        .fetch_last_i (fetch_last),
        .fetch_grant_o(port_fetch_grant[p]),
        .bank_rdata_o (bank_rdata[p]),
        .done_o       (done[p]),
        .fail_o       (fail[p]),
        .err_valid_o  (port_err_valid[p]),
        .err_addr_o   (port_err_addr[p]),
        .axi_req_o    (axi_req_o[p]),
        .axi_rsp_i    (axi_rsp_i[p])
    );
  end

  // error events, lowest port first
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      err_valid_q <= 1'b0;
      err_q <= '{code: irz_pkg::StatusOk, addr: '0};
    end else begin
      err_valid_q <= (|port_err_valid) && !kill_i;
      for (int p = NumPorts - 1; p >= 0; p--) begin
        if (port_err_valid[p]) begin
          err_q <= '{code: irz_pkg::StatusReadError, addr: port_err_addr[p]};
        end
      end
    end
  end

  assign err_valid_o = err_valid_q;
  assign err_o = err_q;

  assign idle_o = !(|port_busy) && !(|client_busy) && !err_valid_q;

`ifndef SYNTHESIS
  for (genvar c = 0; c < NumClients; c++) begin : gen_client_check
    property p_one_port_grant;
      @(posedge clk_i) disable iff (!rst_ni) issue_grant[c] |-> issue_valid[c];
    endproperty
    assert property (p_one_port_grant);
  end

  for (genvar p = 0; p < NumPorts; p++) begin : gen_port_check
    property p_issue_grant_matches;
      @(posedge clk_i) disable iff (!rst_ni) (port_issue_grant[p] & ~port_issue_valid[p]) == '0;
    endproperty
    assert property (p_issue_grant_matches);

    property p_fetch_grant_matches;
      @(posedge clk_i) disable iff (!rst_ni) (port_fetch_grant[p] & ~port_fetch_valid[p]) == '0;
    endproperty
    assert property (p_fetch_grant_matches);
  end

  property p_idle_means_empty;
    @(posedge clk_i) disable iff (!rst_ni) idle_o |-> (rsp_valid_o == '0);
  endproperty
  assert property (p_idle_means_empty);

  // the command processor holds kill until the engine is idle
  property p_kill_held_until_idle;
    @(posedge clk_i) disable iff (!rst_ni) $fell(
        kill_i
    ) |-> $past(
        idle_o
    );
  endproperty
  assume property (p_kill_held_until_idle);
`endif

endmodule
