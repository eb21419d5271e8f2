module irz_rd_engine_core #(
    parameter irz_pkg::irz_cfg_t Cfg = irz_pkg::IrzDefaultCfg,
    parameter type axi_req_t = irz_pkg::axi_rd_req_t,
    parameter type axi_rsp_t = irz_pkg::axi_rd_rsp_t,
    parameter int unsigned NumClients = irz_pkg::NumRdClients,
    parameter int unsigned ClientOutDepth = 3
) (
    input  logic                                  clk_i,
    input  logic                                  rst_ni,
    input  logic                                  active_i,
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
  localparam int unsigned NumSlots = Cfg.RdIds;
  localparam int unsigned SlotW = $clog2(Cfg.RdIds);
  localparam int unsigned NumBanks = irz_pkg::MaxBurstBeats;
  localparam int unsigned BeatW = $clog2(irz_pkg::MaxBurstBeats);
  localparam int unsigned OrderW = irz_pkg::rd_order_width(Cfg);

  typedef logic [OrderW-1:0] order_t;

  // client side
  logic                 [NumClients-1:0] client_busy;
  logic                 [NumClients-1:0] issue_valid;
  logic                 [     PortW-1:0] issue_port      [NumClients];
  irz_pkg::irz_rd_req_t                  issue_req       [NumClients];
  logic                 [NumClients-1:0] issue_grant;
  logic                 [     SlotW-1:0] issue_slot      [NumClients];
  logic                 [       IdW-1:0] issue_id        [NumClients];
  logic                 [NumClients-1:0] fetch_valid;
  logic                 [     PortW-1:0] fetch_port      [NumClients];
  logic                 [     BeatW-1:0] fetch_beat      [NumClients];
  logic                 [     SlotW-1:0] fetch_slot      [NumClients];
  logic                 [NumClients-1:0] fetch_last;
  logic                 [NumClients-1:0] fetch_grant;
  order_t                                order_in        [NumClients];
  logic                 [NumClients-1:0] order_ready;
  logic                 [NumClients-1:0] order_valid;
  order_t                                order_out       [NumClients];
  logic                 [NumClients-1:0] order_pop;
  logic                 [NumClients-1:0] order_held;

  // port side
  logic                 [  NumPorts-1:0] port_busy;
  logic                 [NumClients-1:0] port_issue_valid[  NumPorts];
  logic                 [NumClients-1:0] port_issue_grant[  NumPorts];
  logic                 [     SlotW-1:0] port_issue_slot [  NumPorts];
  logic                 [       IdW-1:0] port_issue_id   [  NumPorts];
  logic                 [NumClients-1:0] port_fetch_valid[  NumPorts];
  logic                 [NumClients-1:0] port_fetch_grant[  NumPorts];
  irz_pkg::axi_data_t                    bank_rdata      [  NumPorts] [NumBanks];
  logic                 [  NumSlots-1:0] done            [  NumPorts];
  logic                 [  NumSlots-1:0] fail            [  NumPorts];
  logic                 [  NumPorts-1:0] port_err_valid;
  irz_pkg::axi_addr_t                    port_err_addr   [  NumPorts];

  logic                                  err_valid_q;
  irz_pkg::irz_err_t                     err_q;

  // clients
  for (genvar c = 0; c < NumClients; c++) begin : gen_client
    localparam int unsigned OrderDepth = irz_pkg::rd_order_depth(Cfg, c);

    logic [$clog2(OrderDepth+1)-1:0] order_count;

    // bursts of the client in issue order, one entry per id of its quota
    irz_fifo_ram #(
        .T    (order_t),
        .Depth(OrderDepth)
    ) u_order (
        .clk_i      (clk_i),
        .rst_ni     (rst_ni),
        .flush_i    (kill_i),
        .in_valid_i (issue_grant[c]),
        .in_ready_o (order_ready[c]),
        .in_data_i  (order_in[c]),
        .out_valid_o(order_valid[c]),
        .out_ready_i(order_pop[c]),
        .out_data_o (order_out[c]),
        .count_o    (order_count)
    );

    assign order_held[c] = (order_count != '0);

    irz_rd_engine_client #(
        .Cfg     (Cfg),
        .OutDepth(ClientOutDepth)
    ) u_client (
        .clk_i        (clk_i),
        .rst_ni       (rst_ni),
        .active_i     (active_i),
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
        .issue_slot_i (issue_slot[c]),
        .fetch_valid_o(fetch_valid[c]),
        .fetch_port_o (fetch_port[c]),
        .fetch_beat_o (fetch_beat[c]),
        .fetch_slot_o (fetch_slot[c]),
        .fetch_last_o (fetch_last[c]),
        .fetch_grant_i(fetch_grant[c]),
        .order_o      (order_in[c]),
        .order_ready_i(order_ready[c]),
        .order_valid_i(order_valid[c]),
        .order_i      (order_out[c]),
        .order_pop_o  (order_pop[c]),
        .order_held_i (order_held[c]),
        .done_i       (done),
        .fail_i       (fail),
        .bank_rdata_i (bank_rdata)
    );

    assign issue_grant[c] = port_issue_grant[issue_port[c]][c];
    assign issue_slot[c] = port_issue_slot[issue_port[c]];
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
        .active_i     (active_i),
        .kill_i       (kill_i),
        .busy_o       (port_busy[p]),
        .issue_valid_i(port_issue_valid[p]),
        .issue_req_i  (issue_req),
        .issue_grant_o(port_issue_grant[p]),
        .issue_slot_o (port_issue_slot[p]),
        .issue_id_o   (port_issue_id[p]),
        .fetch_valid_i(port_fetch_valid[p]),
        .fetch_beat_i (fetch_beat),
        .fetch_slot_i (fetch_slot),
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
  // a flop whose reset saw no falling edge in simulation takes its reset value at the first clock
  // edge, so the checks of outputs in reset start after that edge
  logic first_edge_q;

  initial begin
    first_edge_q = 1'b0;
  end

  always @(posedge clk_i) begin
    first_edge_q <= 1'b1;
  end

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

  // reference of the bursts in flight, kept per client in issue order with the beats that the
  // memory returned for them
  localparam int unsigned ModelDepth = 2 * NumPorts * NumIds;
  localparam int unsigned ModelSlotW = $clog2(ModelDepth);
  localparam int unsigned ClientW = $clog2(NumClients);
  localparam int unsigned ReturnBound = NumClients + 8;
  localparam int unsigned ByteW = $clog2(irz_pkg::BeatBytes);

  irz_pkg::axi_data_t                  model_data        [NumClients] [ModelDepth] [NumBanks];
  logic                                model_err         [NumClients] [ModelDepth];
  int unsigned                         model_len         [NumClients] [ModelDepth];
  int unsigned                         model_arrived     [NumClients] [ModelDepth];
  int unsigned                         model_head        [NumClients];
  int unsigned                         model_tail        [NumClients];
  int unsigned                         model_beat        [NumClients];
  logic               [   ClientW-1:0] model_client_of   [  NumPorts] [    NumIds];
  logic               [ModelSlotW-1:0] model_slot_of     [  NumPorts] [    NumIds];
  logic                                model_kept        [  NumPorts] [    NumIds];
  int unsigned                         model_count       [  NumPorts] [    NumIds];
  logic                                model_owed        [  NumPorts] [    NumIds];

  logic               [NumClients-1:0] expect_valid_q;
  logic               [NumClients-1:0] expect_last_q;
  logic               [NumClients-1:0] expect_err_q;
  logic               [NumClients-1:0] expect_complete_q;
  irz_pkg::axi_data_t                  expect_data_q     [NumClients];
  logic               [  NumPorts-1:0] ar_reuse_q;
  logic                                owed_any_q;
  int unsigned                         starve_q          [NumClients];

  // the model applies the events of one cycle in order, returns before issues before kill, so
  // its arrays take blocking writes
  // verilator lint_off BLKSEQ
  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int c = 0; c < NumClients; c++) begin
        model_head[c] = 0;
        model_tail[c] = 0;
        model_beat[c] = 0;
      end
      for (int p = 0; p < NumPorts; p++) begin
        for (int i = 0; i < NumIds; i++) begin
          model_kept[p][i]  = 1'b0;
          model_owed[p][i]  = 1'b0;
          model_count[p][i] = 0;
        end
      end
      ar_reuse_q <= '0;
    end else begin
      // returned beats
      for (int c = 0; c < NumClients; c++) begin
        if (rsp_valid_o[c] && rsp_ready_i[c] && (model_head[c] != model_tail[c])) begin
          if (model_beat[c] == model_len[c][ModelSlotW'(model_head[c])]) begin
            model_head[c] = model_head[c] + 1;
            model_beat[c] = 0;
          end else begin
            model_beat[c] = model_beat[c] + 1;
          end
        end
      end

      // issued bursts
      for (int c = 0; c < NumClients; c++) begin
        if (issue_grant[c]) begin
          model_len[c][ModelSlotW'(model_tail[c])] = int'(issue_req[c].len);
          model_err[c][ModelSlotW'(model_tail[c])] = 1'b0;
          model_arrived[c][ModelSlotW'(model_tail[c])] = 0;
          model_client_of[issue_port[c]][issue_id[c]] = ClientW'(c);
          model_slot_of[issue_port[c]][issue_id[c]] = ModelSlotW'(model_tail[c]);
          model_kept[issue_port[c]][issue_id[c]] = 1'b1;
          model_tail[c] = model_tail[c] + 1;
        end
      end

      // address and data at the axi ports
      for (int p = 0; p < NumPorts; p++) begin
        ar_reuse_q[p] <= 1'b0;
        if (axi_req_o[p].ar_valid && axi_rsp_i[p].ar_ready) begin
          ar_reuse_q[p] <= model_owed[p][axi_req_o[p].ar.id[IdW-1:0]];
          model_owed[p][axi_req_o[p].ar.id[IdW-1:0]]  = 1'b1;
          model_count[p][axi_req_o[p].ar.id[IdW-1:0]] = 0;
        end
        if (axi_rsp_i[p].r_valid && axi_req_o[p].r_ready) begin
          automatic logic [IdW-1:0] id = axi_rsp_i[p].r.id[IdW-1:0];
          automatic logic [ClientW-1:0] c = model_client_of[p][id];
          automatic logic [ModelSlotW-1:0] slot = model_slot_of[p][id];
          if (model_kept[p][id] && (model_count[p][id] < NumBanks)) begin
            model_data[c][slot][model_count[p][id]] = axi_rsp_i[p].r.data;
            model_err[c][slot] = model_err[c][slot] || axi_rsp_i[p].r.resp[1];
            model_arrived[c][slot] = model_arrived[c][slot] + 1;
          end
          model_count[p][id] = model_count[p][id] + 1;
          if (axi_rsp_i[p].r.last) begin
            model_owed[p][id] = 1'b0;
          end
        end
      end

      // kill drops every burst in flight
      if (kill_i) begin
        for (int c = 0; c < NumClients; c++) begin
          model_head[c] = model_tail[c];
          model_beat[c] = 0;
        end
        for (int p = 0; p < NumPorts; p++) begin
          for (int i = 0; i < NumIds; i++) begin
            model_kept[p][i] = 1'b0;
          end
        end
      end
    end

    for (int c = 0; c < NumClients; c++) begin
      automatic logic [ModelSlotW-1:0] slot = ModelSlotW'(model_head[c]);
      expect_valid_q[c] <= (model_head[c] != model_tail[c]);
      expect_data_q[c] <= model_data[c][slot][model_beat[c]%NumBanks];
      expect_last_q[c] <= (model_beat[c] == model_len[c][slot]);
      expect_err_q[c] <= model_err[c][slot];
      expect_complete_q[c] <= (model_head[c] != model_tail[c]) &&
          (model_arrived[c][slot] == model_len[c][slot] + 1);
    end
    owed_any_q <= 1'b0;
    for (int p = 0; p < NumPorts; p++) begin
      for (int i = 0; i < NumIds; i++) begin
        if (model_owed[p][i]) begin
          owed_any_q <= 1'b1;
        end
      end
    end
  end
  // verilator lint_on BLKSEQ

  // cycles in which a complete burst waits at the head of a ready client
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int c = 0; c < NumClients; c++) begin
        starve_q[c] <= 0;
      end
    end else begin
      for (int c = 0; c < NumClients; c++) begin
        if (expect_complete_q[c] && rsp_ready_i[c] && !rsp_valid_o[c] && !kill_i) begin
          starve_q[c] <= starve_q[c] + 1;
        end else begin
          starve_q[c] <= 0;
        end
      end
    end
  end

  for (genvar c = 0; c < NumClients; c++) begin : gen_model_check
    property p_return_expected;
      @(posedge clk_i) disable iff (!rst_ni)
      rsp_valid_o[c] && rsp_ready_i[c] |-> expect_valid_q[c] && (rsp_o[c].data == expect_data_q[c]) &&
          (rsp_o[c].last == expect_last_q[c]) && (rsp_o[c].err == expect_err_q[c]);
    endproperty
    assert property (p_return_expected);

    property p_return_within_bound;
      @(posedge clk_i) disable iff (!rst_ni) starve_q[c] < ReturnBound;
    endproperty
    assert property (p_return_within_bound);

    property p_idle_returned_all;
      @(posedge clk_i) disable iff (!rst_ni) idle_o |-> !expect_valid_q[c];
    endproperty
    assert property (p_idle_returned_all);
  end

  for (genvar p = 0; p < NumPorts; p++) begin : gen_reuse_check
    property p_no_id_reuse;
      @(posedge clk_i) disable iff (!rst_ni) !ar_reuse_q[p];
    endproperty
    assert property (p_no_id_reuse);
  end

  for (genvar p = 0; p < NumPorts; p++) begin : gen_axi_check
    property p_ar_well_formed;
      @(posedge clk_i) disable iff (!rst_ni)
      axi_req_o[p].ar_valid |-> (int'(axi_req_o[p].ar.id) < NumIds) &&
          (axi_req_o[p].ar.len < 8'(NumBanks)) &&
          (axi_req_o[p].ar.size == irz_pkg::AxiSize64B) &&
          (axi_req_o[p].ar.burst == irz_pkg::AxiBurstIncr) &&
          (axi_req_o[p].ar.addr[ByteW-1:0] == '0);
    endproperty
    assert property (p_ar_well_formed);

    property p_rready_after_reset;
      @(posedge clk_i) disable iff (!rst_ni) active_i |-> axi_req_o[p].r_ready;
    endproperty
    assert property (p_rready_after_reset);

    property p_axi_quiet_in_reset;
      @(posedge clk_i) disable iff (!first_edge_q) !rst_ni |-> !axi_req_o[p].ar_valid && !axi_req_o[p].r_ready;
    endproperty
    assert property (p_axi_quiet_in_reset);
  end

  property p_clients_quiet_in_reset;
    @(posedge clk_i) disable iff (!first_edge_q) !rst_ni |-> (req_ready_o == '0) && (rsp_valid_o == '0);
  endproperty
  assert property (p_clients_quiet_in_reset);

  property p_idle_nothing_owed;
    @(posedge clk_i) disable iff (!rst_ni) idle_o |-> !owed_any_q;
  endproperty
  assert property (p_idle_nothing_owed);
`endif

endmodule
