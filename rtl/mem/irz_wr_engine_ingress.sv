module irz_wr_engine_ingress #(
    parameter irz_pkg::irz_cfg_t Cfg = irz_pkg::IrzDefaultCfg,
    parameter int unsigned NumClients = irz_pkg::NumWrClients,
    parameter int unsigned Port = 0,
    localparam int unsigned ClientIdxW = (NumClients > 1) ? $clog2(NumClients) : 1
) (
    input  logic                                              clk_i,
    input  logic                                              rst_ni,
    input  logic                                              active_i,
    input  logic                                              kill_i,
    input  logic                             [NumClients-1:0] beat_valid_i,
    output logic                             [NumClients-1:0] beat_ready_o,
    input  irz_pkg::irz_wr_beat_t                             beat_i       [NumClients],
    input  logic                             [NumClients-1:0] client_busy_i,
    output logic                             [NumClients-1:0] client_lock_o,
    input  logic                                              rec_valid_i,
    output logic                                              rec_ready_o,
    input  irz_pkg::irz_rec_req_t                             rec_i,
    input  logic                                              rec_room_i,
    input  logic                                              beat_room_i,
    input  logic                                              burst_room_i,
    output logic                                              stage_valid_o,
    output irz_wr_engine_pkg::irz_wr_stage_t                  stage_o
);

  import irz_wr_engine_pkg::*;

  localparam int unsigned PortIdxW = (Cfg.NumWrPorts > 1) ? $clog2(Cfg.NumWrPorts) : 1;
  localparam int unsigned HalfBytes = irz_pkg::BeatBytes / 2;

  function automatic logic on_port(logic [PortIdxW-1:0] port);
    return (Cfg.NumWrPorts < 2) || (port == PortIdxW'(Port));
  endfunction

  logic                                   locked_q;
  logic                  [ClientIdxW-1:0] lock_client_q;
  irz_pkg::axi_addr_t                     lock_addr_q;
  logic                  [  BeatIdxW-1:0] lock_len_q;
  logic                  [  BeatIdxW-1:0] lock_index_q;
  irz_pkg::irz_region_e                   lock_region_q;
  logic                                   lock_crosses_q;

  logic                  [ClientIdxW-1:0] park_q;
  logic                  [NumClients-1:0] start_ready;
  logic                  [NumClients-1:0] waiting;
  // only the index of the grant is used
  /* verilator lint_off UNUSEDSIGNAL */
  logic                  [NumClients-1:0] next_grant;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                  [ClientIdxW-1:0] next_park;
  logic                                   park_switch;
  logic                                   park_open;
  logic                                   start_room;
  logic                                   rest_ready;
  logic                                   rest_fire;
  logic                                   start_data;
  logic                                   start_rec;
  logic                                   abandon;
  logic                  [ClientIdxW-1:0] start_client;
  irz_pkg::irz_wr_beat_t                  start_beat;
  irz_pkg::axi_data_t                     rest_data;
  irz_pkg::axi_strb_t                     rest_strb;
  logic                  [    BeatIdxW:0] start_end;

  // start of a burst
  // A client's first beat is taken only by the port parked on that client, and the park moves at
  // the clock edge, so no ready depends on another client's valid. A waiting client holds its beat,
  // so moving the park to it costs no cycle when the parked client is done.
  assign start_room = active_i && !locked_q && beat_room_i && burst_room_i;
  assign start_rec = start_room && rec_valid_i && rec_room_i && on_port(
      rec_i.addr[GranuleLog2+:PortIdxW]
  );
  assign park_open = start_room && !kill_i && !start_rec && !client_busy_i[park_q];

  for (genvar c = 0; c < NumClients; c++) begin : gen_req
    assign start_ready[c] = park_open && (park_q == ClientIdxW'(c)) && on_port(
        beat_i[c].addr[GranuleLog2+:PortIdxW]
    );
    assign client_lock_o[c] = locked_q && (lock_client_q == ClientIdxW'(c));
    assign waiting[c] = beat_valid_i[c] && !beat_ready_o[c] && !kill_i && !client_busy_i[c] &&
        !client_lock_o[c] && on_port(
        beat_i[c].addr[GranuleLog2+:PortIdxW]
    );
  end

  // park on the next waiting client once the parked one is not waiting
  assign park_switch = (|waiting) && !waiting[park_q];

  irz_rr_arb #(
      .N(NumClients)
  ) u_arb (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .req_i      (waiting),
      .grant_o    (next_grant),
      .grant_idx_o(next_park),
      .advance_i  (park_switch)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      park_q <= '0;
    end else if (park_switch) begin
      park_q <= next_park;
    end
  end

  assign start_client = park_q;
  assign start_beat = beat_i[park_q];
  assign start_data = start_ready[park_q] && beat_valid_i[park_q];
  assign start_end = {1'b0, start_beat.addr[ByteIdxW+:BeatIdxW]} + {1'b0, start_beat.len};

  // rest of a locked burst
  assign rest_data = beat_i[lock_client_q].data;
  assign rest_strb = beat_i[lock_client_q].strb;
  assign rest_ready = active_i && locked_q && !kill_i && beat_room_i;
  assign rest_fire = rest_ready && beat_valid_i[lock_client_q];

  // a kill with a burst half taken sends a marker down the pipe instead of a beat, so the port
  // rewinds the beats already staged and releases the burst
  assign abandon = active_i && locked_q && kill_i;

  for (genvar c = 0; c < NumClients; c++) begin : gen_ready
    assign beat_ready_o[c] = start_ready[c] || (rest_ready && (lock_client_q == ClientIdxW'(c)));
  end

  assign rec_ready_o = start_rec;

  // stage beat
  always_comb begin
    stage_valid_o = start_data || start_rec || rest_fire || abandon;
    stage_o.rec = 1'b0;
    stage_o.abandon = abandon;
    stage_o.last = 1'b1;
    stage_o.crosses = lock_crosses_q;
    stage_o.index = lock_index_q;
    stage_o.len = lock_len_q;
    stage_o.region = lock_region_q;
    stage_o.burst_addr = lock_addr_q;
    stage_o.data = rest_data;
    stage_o.strb = rest_strb;

    if (locked_q) begin
      stage_o.last = abandon || (lock_index_q == lock_len_q);
    end else if (start_rec) begin
      stage_o.rec = 1'b1;
      stage_o.crosses = 1'b0;
      stage_o.index = '0;
      stage_o.len = '0;
      stage_o.region = irz_pkg::RegionOut0;
      stage_o.burst_addr = {rec_i.addr[irz_pkg::AxiAddrW-1:ByteIdxW], ByteIdxW'(0)};
      stage_o.data = {rec_i.data, rec_i.data};
      stage_o.strb = rec_i.addr[ByteIdxW-1] ? {{HalfBytes{1'b1}}, {HalfBytes{1'b0}}} :
          {{HalfBytes{1'b0}}, {HalfBytes{1'b1}}};
    end else begin
      stage_o.last = (start_beat.len == '0);
      stage_o.crosses = start_end[BeatIdxW];
      stage_o.index = '0;
      stage_o.len = start_beat.len;
      stage_o.region = start_beat.region;
      stage_o.burst_addr = {start_beat.addr[irz_pkg::AxiAddrW-1:ByteIdxW], ByteIdxW'(0)};
      stage_o.data = start_beat.data;
      stage_o.strb = start_beat.strb;
    end
  end

  // burst lock
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      locked_q <= 1'b0;
      lock_client_q <= '0;
      lock_index_q <= '0;
    end else if (abandon) begin
      locked_q <= 1'b0;
    end else if (rest_fire) begin
      lock_index_q <= lock_index_q + 1'b1;
      if (lock_index_q == lock_len_q) begin
        locked_q <= 1'b0;
      end
    end else if (start_data && (start_beat.len != '0)) begin
      locked_q <= 1'b1;
      lock_client_q <= start_client;
      lock_index_q <= BeatIdxW'(1);
    end
  end

  always_ff @(posedge clk_i) begin
    if (start_data && !locked_q) begin
      lock_addr_q <= {start_beat.addr[irz_pkg::AxiAddrW-1:ByteIdxW], ByteIdxW'(0)};
      lock_len_q <= start_beat.len;
      lock_region_q <= start_beat.region;
      lock_crosses_q <= start_end[BeatIdxW];
    end
  end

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

  property p_one_source;
    @(posedge clk_i) disable iff (!rst_ni) $onehot0(
        {start_data, start_rec, rest_fire, abandon}
    );
  endproperty
  assert property (p_one_source);

  property p_no_beat_in_kill;
    @(posedge clk_i) disable iff (!rst_ni) kill_i |-> !(|(beat_valid_i & beat_ready_o));
  endproperty
  assert property (p_no_beat_in_kill);

  property p_first_beat_aligned;
    @(posedge clk_i) disable iff (!rst_ni) start_data |-> start_beat.addr[ByteIdxW-1:0] == '0;
  endproperty
  assert property (p_first_beat_aligned);

  property p_last_flag_first;
    @(posedge clk_i) disable iff (!rst_ni) start_data |-> start_beat.last == (start_beat.len == '0);
  endproperty
  assert property (p_last_flag_first);

  property p_last_flag_rest;
    @(posedge clk_i) disable iff (!rst_ni)
    rest_fire |-> beat_i[lock_client_q].last == (lock_index_q == lock_len_q);
  endproperty
  assert property (p_last_flag_rest);

  property p_record_aligned;
    @(posedge clk_i) disable iff (!rst_ni) start_rec |-> rec_i.addr[ByteIdxW-2:0] == '0;
  endproperty
  assert property (p_record_aligned);

  property p_lock_client_free;
    @(posedge clk_i) disable iff (!rst_ni) locked_q |-> !client_busy_i[lock_client_q];
  endproperty
  assert property (p_lock_client_free);

  property p_park_in_range;
    @(posedge clk_i) disable iff (!rst_ni) int'(park_q) < NumClients;
  endproperty
  assert property (p_park_in_range);

  // only the parked client sees a ready for its first beat
  property p_start_only_parked;
    @(posedge clk_i) disable iff (!rst_ni) (start_ready & ~(NumClients'(1) << park_q)) == '0;
  endproperty
  assert property (p_start_only_parked);

  property p_no_ready_in_reset;
    @(posedge clk_i) disable iff (!first_edge_q) !rst_ni |-> !(|beat_ready_o) && !rec_ready_o && !stage_valid_o;
  endproperty
  assert property (p_no_ready_in_reset);
`endif

endmodule
