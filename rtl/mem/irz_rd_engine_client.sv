module irz_rd_engine_client #(
    parameter irz_pkg::irz_cfg_t Cfg = irz_pkg::IrzDefaultCfg,
    parameter int unsigned OutDepth = 3,
    localparam int unsigned NumPorts = Cfg.NumRdPorts,
    localparam int unsigned PortW = $clog2(Cfg.NumRdPorts),
    localparam int unsigned NumSlots = Cfg.RdIds,
    localparam int unsigned SlotW = $clog2(Cfg.RdIds),
    localparam int unsigned NumBanks = irz_pkg::MaxBurstBeats,
    localparam int unsigned BeatW = $clog2(irz_pkg::MaxBurstBeats),
    localparam int unsigned OrderW = irz_pkg::rd_order_width(Cfg)
) (
    input  logic                                clk_i,
    input  logic                                rst_ni,
    input  logic                                active_i,
    input  logic                                kill_i,
    output logic                                busy_o,
    input  logic                                req_valid_i,
    output logic                                req_ready_o,
    input  irz_pkg::irz_rd_req_t                req_i,
    output logic                                rsp_valid_o,
    input  logic                                rsp_ready_i,
    output irz_pkg::irz_rd_rsp_t                rsp_o,
    output logic                                issue_valid_o,
    output logic                 [   PortW-1:0] issue_port_o,
    output irz_pkg::irz_rd_req_t                issue_req_o,
    input  logic                                issue_grant_i,
    input  logic                 [   SlotW-1:0] issue_slot_i,
    output logic                                fetch_valid_o,
    output logic                 [   PortW-1:0] fetch_port_o,
    output logic                 [   BeatW-1:0] fetch_beat_o,
    output logic                 [   SlotW-1:0] fetch_slot_o,
    output logic                                fetch_last_o,
    input  logic                                fetch_grant_i,
    output logic                 [  OrderW-1:0] order_o,
    input  logic                                order_ready_i,
    input  logic                                order_valid_i,
    input  logic                 [  OrderW-1:0] order_i,
    output logic                                order_pop_o,
    input  logic                                order_held_i,
    input  logic                 [NumSlots-1:0] done_i       [NumPorts],
    input  logic                 [NumSlots-1:0] fail_i       [NumPorts],
    input  irz_pkg::axi_data_t                  bank_rdata_i [NumPorts][NumBanks]
);

  localparam int unsigned PortLsb = $clog2(irz_pkg::GranuleBytes);
  localparam int unsigned CreditW = $clog2(OutDepth + 1);

  typedef struct packed {
    logic [PortW-1:0] port;
    logic [SlotW-1:0] slot;
    logic [BeatW-1:0] len;
  } order_t;

  // request queue
  logic                               req_in_valid;
  logic                               req_in_ready;
  logic                               head_valid;
  irz_pkg::irz_rd_req_t               head;
  logic                 [        1:0] req_count;

  // order queue
  order_t                             order_in;
  order_t                             order_out;

  // burst being returned
  logic                               cur_valid_q;
  order_t                             cur_q;
  logic                 [  BeatW-1:0] beat_q;
  logic                               cur_done_q;
  logic                               cur_fail_q;
  logic                               cur_take;
  logic                               cur_load;

  // read stage and output
  logic                               rd_valid_q;
  logic                 [  PortW-1:0] rd_port_q;
  logic                 [  BeatW-1:0] rd_beat_q;
  logic                               rd_last_q;
  logic                               rd_fail_q;
  irz_pkg::irz_rd_rsp_t               out_in;
  logic                               out_in_ready;
  logic                 [CreditW-1:0] out_count;
  logic                 [CreditW-1:0] credit_q;
  logic                               rsp_pop;

  // requests
  assign req_in_valid = req_valid_i && active_i && !kill_i;
  assign req_ready_o  = req_in_ready && active_i && !kill_i;

  irz_fifo #(
      .T    (irz_pkg::irz_rd_req_t),
      .Depth(2)
  ) u_req (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (kill_i),
      .in_valid_i (req_in_valid),
      .in_ready_o (req_in_ready),
      .in_data_i  (req_i),
      .out_valid_o(head_valid),
      .out_ready_i(issue_grant_i),
      .out_data_o (head),
      .count_o    (req_count)
  );

  assign issue_valid_o = head_valid && order_ready_i && !kill_i;
  assign issue_port_o = head.addr[PortLsb+:PortW];
  assign issue_req_o = head;

  // order of issue
  assign order_in.port = issue_port_o;
  assign order_in.slot = issue_slot_i;
  assign order_in.len = head.len;

  // the order fifo sits in the core at the client's own depth, the only difference between
  // clients, so that every client is the same module
  assign order_o = order_in;
  assign order_out = order_t'(order_i);
  assign order_pop_o = cur_load;

  // current burst
  assign cur_take = fetch_grant_i && fetch_last_o;
  assign cur_load = (!cur_valid_q || cur_take) && order_valid_i && !kill_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cur_valid_q <= 1'b0;
      cur_q <= '0;
      beat_q <= '0;
      cur_done_q <= 1'b0;
      cur_fail_q <= 1'b0;
    end else if (kill_i) begin
      cur_valid_q <= 1'b0;
      cur_done_q  <= 1'b0;
    end else begin
      if (cur_load) begin
        cur_valid_q <= 1'b1;
        cur_q <= order_out;
        beat_q <= '0;
      end else if (cur_take) begin
        cur_valid_q <= 1'b0;
      end else if (fetch_grant_i) begin
        beat_q <= beat_q + 1'b1;
      end

      // a burst is returned only when all its beats are in, so its error flag is final.
      if (cur_load) begin
        cur_done_q <= done_i[order_out.port][order_out.slot];
        cur_fail_q <= fail_i[order_out.port][order_out.slot];
      end else begin
        cur_done_q <= cur_valid_q && !cur_take && done_i[cur_q.port][cur_q.slot];
        cur_fail_q <= fail_i[cur_q.port][cur_q.slot];
      end
    end
  end

  assign fetch_valid_o = cur_valid_q && cur_done_q && (credit_q < CreditW'(OutDepth)) && !kill_i;
  assign fetch_port_o  = cur_q.port;
  assign fetch_beat_o  = beat_q;
  assign fetch_slot_o  = cur_q.slot;
  assign fetch_last_o  = (beat_q == cur_q.len);

  // bank read stage
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rd_valid_q <= 1'b0;
      rd_port_q  <= '0;
      rd_beat_q  <= '0;
      rd_last_q  <= 1'b0;
      rd_fail_q  <= 1'b0;
    end else begin
      rd_valid_q <= fetch_grant_i && !kill_i;
      if (fetch_grant_i) begin
        rd_port_q <= cur_q.port;
        rd_beat_q <= beat_q;
        rd_last_q <= fetch_last_o;
        rd_fail_q <= cur_fail_q;
      end
    end
  end

  assign out_in.data = bank_rdata_i[rd_port_q][rd_beat_q];
  assign out_in.last = rd_last_q;
  assign out_in.err  = rd_fail_q;

  irz_fifo #(
      .T    (irz_pkg::irz_rd_rsp_t),
      .Depth(OutDepth)
  ) u_out (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (kill_i),
      .in_valid_i (rd_valid_q && !kill_i),
      .in_ready_o (out_in_ready),
      .in_data_i  (out_in),
      .out_valid_o(rsp_valid_o),
      .out_ready_i(rsp_ready_i),
      .out_data_o (rsp_o),
      .count_o    (out_count)
  );

  assign rsp_pop = rsp_valid_o && rsp_ready_i;

  // output slots reserved by bank reads
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      credit_q <= '0;
    end else if (kill_i) begin
      credit_q <= '0;
    end else begin
      credit_q <= credit_q + CreditW'(fetch_grant_i) - CreditW'(rsp_pop);
    end
  end

  assign busy_o = (req_count != '0) || order_held_i || cur_valid_q || rd_valid_q ||
      (out_count != '0);

`ifndef SYNTHESIS
  int unsigned issue_seq_q;
  int unsigned load_seq_q;
  int unsigned seq_of[NumPorts][NumSlots];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      issue_seq_q <= 0;
      load_seq_q  <= 0;
    end else if (kill_i) begin
      issue_seq_q <= 0;
      load_seq_q  <= 0;
    end else begin
      if (issue_grant_i) begin
        issue_seq_q <= issue_seq_q + 1;
        seq_of[issue_port_o][issue_slot_i] <= issue_seq_q;
      end
      if (cur_load) begin
        load_seq_q <= load_seq_q + 1;
      end
    end
  end

  property p_req_hold;
    @(posedge clk_i) disable iff (!rst_ni)
    req_valid_i && !req_ready_o && !kill_i |=> kill_i || (req_valid_i && $stable(
        req_i
    ));
  endproperty
  assert property (p_req_hold);

  property p_req_in_granule;
    @(posedge clk_i) disable iff (!rst_ni) req_valid_i |-> (req_i.addr[$clog2(
        irz_pkg::BeatBytes
    )-1:0] == '0) && ({1'b0, req_i.addr[PortLsb-1:$clog2(
        irz_pkg::BeatBytes
    )]} + {1'b0, req_i.len} < 3'(irz_pkg::MaxBurstBeats));
  endproperty
  assert property (p_req_in_granule);

  property p_rsp_hold;
    @(posedge clk_i) disable iff (!rst_ni)
    rsp_valid_o && !rsp_ready_i && !kill_i |=> kill_i || (rsp_valid_o && $stable(
        rsp_o
    ));
  endproperty
  assert property (p_rsp_hold);

  property p_order_room;
    @(posedge clk_i) disable iff (!rst_ni) issue_grant_i |-> issue_valid_o && order_ready_i;
  endproperty
  assert property (p_order_room);

  property p_out_room;
    @(posedge clk_i) disable iff (!rst_ni) rd_valid_q && !kill_i |-> out_in_ready;
  endproperty
  assert property (p_out_room);

  property p_credit_bound;
    @(posedge clk_i) disable iff (!rst_ni) credit_q == out_count + CreditW'(rd_valid_q);
  endproperty
  assert property (p_credit_bound);

  property p_fetch_only_done;
    @(posedge clk_i) disable iff (!rst_ni) fetch_grant_i |-> fetch_valid_o && done_i[cur_q.port][cur_q.slot];
  endproperty
  assert property (p_fetch_only_done);

  property p_return_in_order;
    @(posedge clk_i) disable iff (!rst_ni)
    cur_load |-> seq_of[order_out.port][order_out.slot] == load_seq_q;
  endproperty
  assert property (p_return_in_order);

  property p_load_after_issue;
    @(posedge clk_i) disable iff (!rst_ni) cur_load |-> load_seq_q < issue_seq_q;
  endproperty
  assert property (p_load_after_issue);
`endif

endmodule
