module rd_engine_env #(
    parameter irz_pkg::irz_cfg_t Cfg = irz_pkg::IrzTestCfg
) (
    input logic clk,
    input logic run
);

  import irz_pkg::*;
  import rd_engine_tb_pkg::*;

  localparam int unsigned NumClients = NumRdClients;
  localparam int unsigned NumPorts = Cfg.NumRdPorts;
  localparam int unsigned KillIdleBound = 2;
  localparam int unsigned DrainIdleBound = 4;
  localparam int unsigned ClientSpan = 65536;
  localparam int unsigned NumSlots = Cfg.RdIds;
  localparam int unsigned OutFifoDepth = 3;
  // the beat is registered, its id is free the cycle after, the owner's count is lowered and the id
  // becomes the free candidate the cycle after that, and ARVALID follows the grant by one cycle. an
  // id therefore returns on AR no earlier than 4 cycles after its RLAST handshake, one more than the
  // interface specification promises the memory.
  localparam int unsigned MinIdReuseGap = 4;
  localparam int unsigned SettleCycles = 50;

  typedef enum int {
    ModeRandom,
    ModeCollide,
    ModeRate,
    ModeKillHeld,
    ModeSlotHold,
    ModeIdReuse
  } mode_e;

  typedef struct {
    axi_addr_t   addr;
    int unsigned len;
  } burst_rec_t;

  // dut ports
  logic                             rst_n;
  logic                             kill_cmd;
  logic                             kill;
  logic                             idle;
  logic                             err_valid;
  irz_err_t                         err;
  logic            [NumClients-1:0] req_valid;
  logic            [NumClients-1:0] req_ready;
  irz_rd_req_t                      req              [NumClients];
  logic            [NumClients-1:0] rsp_valid;
  logic            [NumClients-1:0] rsp_ready;
  irz_rd_rsp_t                      rsp              [NumClients];
  axi_rd_req_t                      axi_req          [  NumPorts];
  axi_rd_rsp_t                      axi_rsp          [  NumPorts];

  // memory side
  int unsigned                      mem_outstanding  [  NumPorts];
  longint unsigned                  mem_beats        [  NumPorts];
  longint unsigned                  mem_last_beat    [  NumPorts];

  // test state
  mode_e                            mode;
  int unsigned                      bursts;
  int unsigned                      req_rate;
  int unsigned                      rsp_rate;
  int unsigned                      kills;
  int unsigned                      resets;
  logic            [NumClients-1:0] clients;
  bit                               generate_on;
  bit                               rsp_hold;
  logic            [NumClients-1:0] rsp_held;
  int unsigned                      limit            [NumClients];
  logic            [           1:0] fixed_len        [NumClients];
  burst_rec_t                       expect_q         [NumClients] [         $];
  int unsigned                      beat_pos         [NumClients];
  int unsigned                      issued           [NumClients];
  int unsigned                      delivered        [NumClients];
  longint unsigned                  beats_out        [NumClients];
  longint unsigned                  seq_granule      [NumClients];
  longint unsigned                  err_bursts_seen;
  longint unsigned                  err_events;
  longint unsigned                  kill_start;
  bit                               kill_prev;

  // ids and slots seen at the ports
  int unsigned                      ids_held         [  NumPorts] [NumClients];
  int unsigned                      ids_peak         [  NumPorts] [NumClients];
  int                               slots_held       [  NumPorts] [NumClients];
  int unsigned                      ars              [  NumPorts] [NumClients];
  int                               id_client        [  NumPorts] [ Cfg.RdIds];
  axi_addr_t                        id_addr          [  NumPorts] [ Cfg.RdIds];
  bit                               id_landed        [  NumPorts] [ Cfg.RdIds];
  longint unsigned                  id_land_cycle    [  NumPorts] [ Cfg.RdIds];
  longint unsigned                  port_event_cycle;
  longint unsigned                  reuse_gap_min;
  longint unsigned                  reuse_at_min;
  longint unsigned                  reuse_held_data;

  irz_rd_engine #(
      .Cfg           (Cfg),
      .axi_req_t     (axi_rd_req_t),
      .axi_rsp_t     (axi_rd_rsp_t),
      .NumClients    (NumClients),
      .ClientOutDepth(OutFifoDepth)
  ) u_dut (
      .clk_i      (clk),
      .rst_ni     (rst_n),
      .kill_i     (kill_cmd),
      .idle_o     (idle),
      .err_valid_o(err_valid),
      .err_o      (err),
      .req_valid_i(req_valid),
      .req_ready_o(req_ready),
      .req_i      (req),
      .rsp_valid_o(rsp_valid),
      .rsp_ready_i(rsp_ready),
      .rsp_o      (rsp),
      .axi_req_o  (axi_req),
      .axi_rsp_i  (axi_rsp)
  );

  // the engine and its clients see kill through their boundary registers, one cycle after the
  // command processor raises it
  always @(posedge clk) begin
    kill <= kill_cmd;
  end

  for (genvar p = 0; p < NumPorts; p++) begin : gen_mem
    rd_engine_mem #(
        .NumIds(Cfg.RdIds)
    ) u_mem (
        .clk            (clk),
        .rst_n          (rst_n),
        .enable         (run),
        .axi_req        (axi_req[p]),
        .axi_rsp        (axi_rsp[p]),
        .outstanding    (mem_outstanding[p]),
        .beats          (mem_beats[p]),
        .last_beat_cycle(mem_last_beat[p])
    );
  end

  function automatic int unsigned total_outstanding();
    int unsigned n = 0;
    for (int p = 0; p < NumPorts; p++) n += mem_outstanding[p];
    return n;
  endfunction

  function automatic longint unsigned last_r_cycle();
    longint unsigned t = 0;
    for (int p = 0; p < NumPorts; p++) if (mem_last_beat[p] > t) t = mem_last_beat[p];
    return t;
  endfunction

  function automatic bit all_expected_done();
    for (int c = 0; c < NumClients; c++) begin
      if (clients[c] && ((generate_on && issued[c] < limit[c]) || expect_q[c].size() != 0 ||
                         req_valid[c])) begin
        return 1'b0;
      end
    end
    return 1'b1;
  endfunction

  // next request of a client
  function automatic irz_rd_req_t next_request(int c);
    irz_rd_req_t r;
    axi_addr_t   base;
    int unsigned start;
    int unsigned len;
    base = axi_addr_t'(c + 1) << 24;
    case (mode)
      ModeRate: begin
        r.addr = base + axi_addr_t'(seq_granule[c] * GranuleBytes);
        r.len  = 2'd3;
        seq_granule[c]++;
      end
      ModeCollide, ModeSlotHold, ModeIdReuse: begin
        r.addr = base + axi_addr_t'(seq_granule[c] * GranuleBytes * NumPorts);
        r.len  = fixed_len[c];
        seq_granule[c]++;
      end
      default: begin
        start = $urandom_range(3);
        len = $urandom_range(3 - start);
        r.addr = base + axi_addr_t'($urandom_range(ClientSpan / GranuleBytes - 1) * GranuleBytes) +
            axi_addr_t'(start * BeatBytes);
        r.len = 2'(len);
      end
    endcase
    return r;
  endfunction

  function automatic int port_of(axi_addr_t addr);
    return int'((addr / GranuleBytes) % NumPorts);
  endfunction

  function automatic int client_of(axi_addr_t addr);
    return int'(addr >> 24) - 1;
  endfunction

  // a slot is freed when its last beat enters the output fifo, which can be before the client takes
  // that beat, so count the bursts of port p that may already sit there.
  function automatic int slots_in_flight(int p, int c);
    int room;
    int left;
    int n;
    room = OutFifoDepth;
    n = 0;
    foreach (expect_q[c][k]) begin
      left = int'(expect_q[c][k].len) + 1 - ((k == 0) ? int'(beat_pos[c]) : 0);
      if (left > room) break;
      room -= left;
      if (port_of(expect_q[c][k].addr) == p) n++;
    end
    return n;
  endfunction

  function automatic bit burst_waiting(int c, axi_addr_t addr);
    foreach (expect_q[c][k]) begin
      if (expect_q[c][k].addr == addr) return 1'b1;
    end
    return 1'b0;
  endfunction

  function automatic void clear_ports();
    for (int p = 0; p < NumPorts; p++) begin
      for (int c = 0; c < NumClients; c++) begin
        ids_held[p][c]   = 0;
        slots_held[p][c] = 0;
      end
      for (int i = 0; i < Cfg.RdIds; i++) begin
        id_client[p][i] = -1;
        id_landed[p][i] = 1'b0;
      end
    end
  endfunction

  function automatic void check_slots(int p, int c);
    int held;
    int slack;
    held  = 0;
    slack = 0;
    if (slots_held[p][c] > int'(rd_slot_cap(Cfg, c)) + slots_in_flight(p, c)) begin
      $fatal(1, "port %0d: client %0d holds %0d slots, over its cap of %0d", p, c,
             slots_held[p][c], rd_slot_cap(Cfg, c));
    end
    for (int k = 0; k < NumClients; k++) begin
      held += slots_held[p][k];
      slack += slots_in_flight(p, k);
    end
    if (held > int'(NumSlots) + slack) begin
      $fatal(1, "port %0d: %0d slots held, more than the %0d of the port", p, held, NumSlots);
    end
  endfunction

  // id reuse, id quotas and slot caps, counted from AR to RLAST and from AR to the last beat read
  function automatic void watch_ports();
    for (int p = 0; p < NumPorts; p++) begin
      if (axi_rsp[p].r_valid && axi_req[p].r_ready) begin
        int id;
        id = int'(axi_rsp[p].r.id);
        port_event_cycle = tb_cycle;
        if (axi_rsp[p].r.last && id < int'(Cfg.RdIds) && id_client[p][id] >= 0 &&
            !id_landed[p][id]) begin
          ids_held[p][id_client[p][id]]--;
          id_landed[p][id] = 1'b1;
          id_land_cycle[p][id] = tb_cycle;
        end
      end

      if (axi_req[p].ar_valid && axi_rsp[p].ar_ready) begin
        int id;
        int c;
        longint unsigned gap;
        id = int'(axi_req[p].ar.id);
        c = client_of(axi_req[p].ar.addr);
        port_event_cycle = tb_cycle;
        if (c < 0 || c >= int'(NumClients) || id >= int'(Cfg.RdIds)) begin
          $fatal(1, "port %0d: AR id %0d address 0x%0h belongs to no client", p, id,
                 axi_req[p].ar.addr);
        end
        if (id_landed[p][id]) begin
          gap = tb_cycle - id_land_cycle[p][id];
          if (gap < MinIdReuseGap) begin
            $fatal(1, "port %0d: id %0d issued again %0d cycles after its last beat", p, id, gap);
          end
          if (gap < reuse_gap_min) begin
            reuse_gap_min = gap;
            reuse_at_min  = 0;
          end
          if (gap == reuse_gap_min) reuse_at_min++;
          if (id_client[p][id] != c && burst_waiting(id_client[p][id], id_addr[p][id])) begin
            reuse_held_data++;
          end
        end
        if (ids_held[p][c] >= rd_quota(Cfg, c)) begin
          $fatal(1, "port %0d: client %0d issued an id with %0d held, its quota is %0d", p, c,
                 ids_held[p][c], rd_quota(Cfg, c));
        end
        ids_held[p][c]++;
        if (ids_held[p][c] > ids_peak[p][c]) ids_peak[p][c] = ids_held[p][c];
        ars[p][c]++;
        id_client[p][id] = c;
        id_addr[p][id]   = axi_req[p].ar.addr;
        id_landed[p][id] = 1'b0;

        // ARs that leave during kill carry discarded ids, which hold no slot
        if (!kill) begin
          slots_held[p][c]++;
          check_slots(p, c);
        end
      end
    end

    if (kill) begin
      for (int p = 0; p < NumPorts; p++) begin
        for (int c = 0; c < NumClients; c++) slots_held[p][c] = 0;
      end
    end
  endfunction

  // clients
  always @(posedge clk) begin
    if (run && rst_n) begin
      for (int c = 0; c < NumClients; c++) begin
        if (req_valid[c] && req_ready[c]) begin
          burst_rec_t b;
          b.addr = req[c].addr;
          b.len  = 32'(req[c].len);
          expect_q[c].push_back(b);
          issued[c]++;
        end

        if (rsp_valid[c] && rsp_ready[c] && !kill) begin
          burst_rec_t b;
          axi_addr_t  beat_addr;
          err_t       e;
          if (expect_q[c].size() == 0) begin
            $fatal(1, "client %0d: response with nothing outstanding", c);
          end
          b = expect_q[c][0];
          beat_addr = b.addr + axi_addr_t'(beat_pos[c] * BeatBytes);
          e = burst_error(b.addr, b.len);
          if (rsp[c].data != data_of(beat_addr)) begin
            $fatal(1, "client %0d: beat %0d of burst 0x%0h has data of 0x%0h", c, beat_pos[c],
                   b.addr, rsp[c].data[63:0]);
          end
          if (rsp[c].last != (beat_pos[c] == b.len)) begin
            $fatal(1, "client %0d: last flag wrong on beat %0d of burst 0x%0h", c, beat_pos[c],
                   b.addr);
          end
          if (rsp[c].err != e.hit) begin
            $fatal(1, "client %0d: err flag %0b on burst 0x%0h, expected %0b", c, rsp[c].err,
                   b.addr, e.hit);
          end
          beats_out[c]++;
          if (beat_pos[c] == b.len) begin
            beat_pos[c] = 0;
            void'(expect_q[c].pop_front());
            delivered[c]++;
            slots_held[port_of(b.addr)][c]--;
            if (slots_held[port_of(b.addr)][c] < 0) begin
              $fatal(1, "client %0d: burst 0x%0h returned without an AR", c, b.addr);
            end
            if (e.hit) err_bursts_seen++;
          end else begin
            beat_pos[c]++;
          end
        end

        if (kill) begin
          req_valid[c] <= 1'b0;
          expect_q[c].delete();
          beat_pos[c] = 0;
        end else if (!req_valid[c] || req_ready[c]) begin
          if (clients[c] && generate_on &&
              issued[c] + 32'(req_valid[c] && req_ready[c]) < limit[c] &&
              $urandom_range(
                  99
              ) < req_rate) begin
            req[c] <= next_request(c);
            req_valid[c] <= 1'b1;
          end else begin
            req_valid[c] <= 1'b0;
          end
        end
        rsp_ready[c] <= !rsp_hold && !rsp_held[c] && ($urandom_range(99) < rsp_rate);
      end
      watch_ports();
    end else begin
      clear_ports();
    end
  end

  // interface checks; the engine's flops behind its reset stage may see no falling reset edge at
  // the start of simulation and take their reset values only at the first clock edge
  always @(posedge clk) begin
    if (run && tb_cycle != 0) begin
      if (!rst_n) begin
        if (req_ready != '0 || rsp_valid != '0 || err_valid) begin
          $fatal(1, "client outputs active in reset");
        end
        for (int p = 0; p < NumPorts; p++) begin
          if (axi_req[p].ar_valid || axi_req[p].r_ready) begin
            $fatal(1, "port %0d: AXI valid or ready in reset", p);
          end
        end
      end else begin
        if (err_valid) begin
          err_events++;
          if (err.code != StatusReadError || !burst_error(err.addr, 0).hit) begin
            $fatal(1, "error event code %0d address 0x%0h is not an erroring burst", err.code,
                   err.addr);
          end
        end
        if (kill && req_ready != '0) begin
          $fatal(1, "request accepted during kill");
        end
        if (kill && kill_prev && rsp_valid != '0) begin
          $fatal(1, "response presented after kill");
        end
        if (idle && (total_outstanding() != 0)) begin
          $fatal(1, "idle with %0d bursts outstanding in memory", total_outstanding());
        end
      end
      kill_prev = kill;
    end
  end

  task automatic wait_cycles(int unsigned n);
    repeat (n) @(posedge clk);
  endtask

  task automatic do_kill();
    longint unsigned last_r;
    kill_start = tb_cycle + 2;
    kill_cmd <= 1'b1;
    @(posedge clk);
    while (!idle) begin
      @(posedge clk);
      if (total_outstanding() == 0 && tb_cycle > last_r_cycle() + KillIdleBound &&
          tb_cycle > kill_start + KillIdleBound && !idle) begin
        $fatal(1, "kill: not idle %0d cycles after the last response", KillIdleBound);
      end
    end
    last_r = last_r_cycle();
    $display("kill at %0d: idle at %0d, last R beat at %0d", kill_start, tb_cycle, last_r);
    wait_cycles($urandom_range(3));
    kill_cmd <= 1'b0;
    @(posedge clk);
  endtask

  task automatic do_reset();
    rst_n <= 1'b0;
    wait_cycles(2 + $urandom_range(6));
    for (int c = 0; c < NumClients; c++) begin
      expect_q[c].delete();
      beat_pos[c] = 0;
    end
    rst_n <= 1'b1;
    @(posedge clk);
  endtask

  task automatic run_random();
    int unsigned events;
    events = kills + resets;
    generate_on = 1'b1;
    for (int i = 0; i < events; i++) begin
      wait_cycles(200 + $urandom_range(2500));
      if (i < kills) begin
        do_kill();
      end else begin
        do_reset();
      end
    end
    while (!all_expected_done()) begin
      @(posedge clk);
    end
  endtask

  // four channels whose oldest bursts sit on one port
  task automatic run_collide();
    longint unsigned release_cycle;
    longint unsigned finish[4];
    int unsigned first_beats;
    first_beats = rd_quota(Cfg, RdSpmvA0) * MaxBurstBeats;
    rsp_hold = 1'b1;
    generate_on = 1'b1;
    wait_cycles(tb_latency + tb_jitter + 200);
    if (total_outstanding() != 0) begin
      $fatal(1, "collide: bursts still outstanding before release");
    end
    release_cycle = tb_cycle;
    rsp_hold = 1'b0;
    for (int k = 0; k < 4; k++) finish[k] = 0;
    while (finish[0] == 0 || finish[1] == 0 || finish[2] == 0 || finish[3] == 0) begin
      @(posedge clk);
      for (int k = 0; k < 4; k++) begin
        if (finish[k] == 0 && beats_out[RdSpmvA0+k] >= first_beats) finish[k] = tb_cycle;
      end
    end
    for (int k = 0; k < 4; k++) begin
      $display("collide: channel %0d returned %0d beats in %0d cycles", k, first_beats,
               finish[k] - release_cycle);
      if (finish[k] - release_cycle > first_beats + 8) begin
        $fatal(1, "collide: channel %0d took %0d cycles for %0d beats", k,
               finish[k] - release_cycle, first_beats);
      end
    end
    while (!all_expected_done()) begin
      @(posedge clk);
    end
  endtask

  // kill while bursts are owed by the memory and finished ones wait behind backpressure
  task automatic run_kill_held();
    int unsigned delay;
    if (!$value$plusargs("kill_delay=%d", delay)) delay = 350;
    rsp_hold = 1'b1;
    generate_on = 1'b1;
    wait_cycles(delay);
    $display("kill_held: %0d bursts owed by the memory at kill", total_outstanding());
    if (total_outstanding() == 0) begin
      $fatal(1, "kill_held: nothing outstanding at kill");
    end
    do_kill();
    rsp_hold = 1'b0;
    while (!all_expected_done()) begin
      @(posedge clk);
    end
  endtask

  // wait until no burst is owed and the ports have been quiet for a while
  task automatic wait_settled(string what);
    longint unsigned start;
    start = tb_cycle;
    wait_cycles(SettleCycles);
    while (total_outstanding() != 0 || tb_cycle < port_event_cycle + SettleCycles) begin
      @(posedge clk);
      if (tb_cycle > start + 4 * (tb_latency + tb_jitter) + 20000) begin
        $fatal(1, "%s: ports still busy after %0d cycles", what, tb_cycle - start);
      end
    end
  endtask

  task automatic wait_delivered(int c, string what);
    longint unsigned start;
    start = tb_cycle;
    while (delivered[c] < limit[c]) begin
      @(posedge clk);
      if (tb_cycle > start + 4 * (tb_latency + tb_jitter) + 20000) begin
        $fatal(1, "%s: client %0d returned %0d of %0d bursts", what, c, delivered[c], limit[c]);
      end
    end
  endtask

  task automatic expect_held(int c, int unsigned bursts_held, string what);
    if (ars[0][c] != bursts_held || slots_held[0][c] != int'(bursts_held) || ids_held[0][c] != 0 ||
        delivered[c] != 0) begin
      $fatal(1, "%s: client %0d has %0d ARs, %0d slots, %0d ids, %0d returned, expected %0d held",
             what, c, ars[0][c], slots_held[0][c], ids_held[0][c], delivered[c], bursts_held);
    end
  endtask

  // a held client at its slot cap with every id landed, beside held clients that fill the rest
  task automatic run_slot_hold();
    int a;
    int b;
    int c;
    int unsigned cap_a;
    int unsigned rest;
    a = RdConvert0;
    b = RdVecX;
    c = RdVecY;
    cap_a = rd_slot_cap(Cfg, a);
    rest = NumSlots - cap_a;
    if (cap_a >= NumSlots || rd_slot_cap(Cfg, b) + rd_slot_cap(Cfg, c) <= rest) begin
      $fatal(1, "slot_hold: the slot caps of this configuration cannot fill the pool");
    end

    rsp_held[a] = 1'b1;
    rsp_held[b] = 1'b1;
    rsp_held[c] = 1'b1;
    limit[a] = cap_a + 2;
    generate_on = 1'b1;
    wait_settled("slot_hold: first client");
    expect_held(a, cap_a, "slot_hold: first client at its cap");

    limit[b] = rd_slot_cap(Cfg, b) + 2;
    limit[c] = rd_slot_cap(Cfg, c) + 2;
    wait_settled("slot_hold: pool");
    expect_held(a, cap_a, "slot_hold: first client beside a full pool");
    if (ars[0][b] + ars[0][c] != rest || slots_held[0][b] + slots_held[0][c] != int'(rest)) begin
      $fatal(1, "slot_hold: clients %0d and %0d took %0d slots, expected the %0d left in the pool",
             b, c, ars[0][b] + ars[0][c], rest);
    end
    $display("slot_hold: client %0d holds %0d slots with no id, clients %0d and %0d hold %0d", a,
             cap_a, b, c, rest);

    // the first client reads its bursts while the others still hold theirs
    rsp_held[a] = 1'b0;
    wait_delivered(a, "slot_hold: first client");
    wait_settled("slot_hold: refill");
    rsp_held[b] = 1'b0;
    rsp_held[c] = 1'b0;
    while (!all_expected_done()) begin
      @(posedge clk);
    end
  endtask

  // ids of a held client reissued to streaming clients, then each client back at its full quota
  task automatic run_id_reuse();
    int a;
    int b;
    int c;
    int trio[3];
    int unsigned stream;
    if (!$value$plusargs("stream=%d", stream)) stream = 200;
    a = RdConvert0;
    b = RdVecX;
    c = RdVecY;
    trio = '{a, b, c};

    rsp_held[a] = 1'b1;
    limit[a] = rd_slot_cap(Cfg, a);
    generate_on = 1'b1;
    wait_settled("id_reuse: held client");
    expect_held(a, rd_slot_cap(Cfg, a), "id_reuse: held client");

    limit[b] = stream;
    limit[c] = stream;
    wait_delivered(b, "id_reuse: streaming");
    wait_delivered(c, "id_reuse: streaming");
    wait_settled("id_reuse: streaming");
    expect_held(a, rd_slot_cap(Cfg, a), "id_reuse: held client after streaming");
    if (reuse_held_data == 0) begin
      $fatal(1, "id_reuse: no id was issued again while its old owner held the data");
    end
    $display("id_reuse: %0d ids issued again while the old owner held the data", reuse_held_data);

    rsp_held[a] = 1'b0;
    wait_delivered(a, "id_reuse: held client");

    // a count left high would keep a client below its quota
    tb_latency = 200;
    foreach (trio[k]) begin
      ids_peak[0][trio[k]] = 0;
      limit[trio[k]] += rd_quota(Cfg, trio[k]) + 2;
      wait_delivered(trio[k], "id_reuse: quota");
      if (ids_peak[0][trio[k]] != rd_quota(Cfg, trio[k])) begin
        $fatal(1, "id_reuse: client %0d held at most %0d ids, its quota is %0d", trio[k],
               ids_peak[0][trio[k]], rd_quota(Cfg, trio[k]));
      end
    end
    while (!all_expected_done()) begin
      @(posedge clk);
    end
  endtask

  task automatic run_rate();
    longint unsigned start_beats[NumPorts];
    longint unsigned start_cycle;
    int unsigned warmup;
    int unsigned window;
    real rate;
    warmup = 2000;
    window = 10000;
    generate_on = 1'b1;
    wait_cycles(warmup);
    start_cycle = tb_cycle;
    for (int p = 0; p < NumPorts; p++) start_beats[p] = mem_beats[p];
    wait_cycles(window);
    for (int p = 0; p < NumPorts; p++) begin
      rate = real'(mem_beats[p] - start_beats[p]) / real'(tb_cycle - start_cycle);
      $display("rate: port %0d %0.4f beats per cycle", p, rate);
      if (rate < 0.98) begin
        $fatal(1, "rate: port %0d sustains only %0.4f beats per cycle", p, rate);
      end
    end
    generate_on = 1'b0;
    while (!all_expected_done()) begin
      @(posedge clk);
    end
  endtask

  initial begin
    string mode_name;
    longint unsigned idle_wait;

    // the falling edge applies the asynchronous reset before the first clock
    rst_n = 1'b1;
    #1;
    rst_n = 1'b0;
    kill_cmd = 1'b0;
    kill = 1'b0;
    req_valid = '0;
    rsp_ready = '0;
    generate_on = 1'b0;
    rsp_hold = 1'b0;
    rsp_held = '0;
    port_event_cycle = 0;
    reuse_gap_min = '1;
    reuse_at_min = 0;
    reuse_held_data = 0;
    err_bursts_seen = 0;
    err_events = 0;
    kill_start = 0;
    kill_prev = 1'b0;
    for (int c = 0; c < NumClients; c++) begin
      req[c] = '0;
      issued[c] = 0;
      delivered[c] = 0;
      beats_out[c] = 0;
      beat_pos[c] = 0;
      seq_granule[c] = 0;
      fixed_len[c] = 2'd3;
      for (int p = 0; p < NumPorts; p++) begin
        ars[p][c] = 0;
        ids_peak[p][c] = 0;
      end
    end
    clear_ports();
    wait (run === 1'b1);

    if (!$value$plusargs("mode=%s", mode_name)) mode_name = "random";
    case (mode_name)
      "collide": mode = ModeCollide;
      "rate": mode = ModeRate;
      "kill_held": mode = ModeKillHeld;
      "slot_hold": mode = ModeSlotHold;
      "id_reuse": mode = ModeIdReuse;
      default: mode = ModeRandom;
    endcase
    if (!$value$plusargs("bursts=%d", bursts)) bursts = 200;
    if (!$value$plusargs("req_rate=%d", req_rate)) req_rate = 70;
    if (!$value$plusargs("rsp_rate=%d", rsp_rate)) rsp_rate = 70;
    if (!$value$plusargs("kills=%d", kills)) kills = 0;
    if (!$value$plusargs("resets=%d", resets)) resets = 0;
    if (!$value$plusargs("clients=%h", clients)) clients = '1;
    if (mode == ModeCollide) begin
      clients = '0;
      for (int k = 0; k < 4; k++) clients[RdSpmvA0+k] = 1'b1;
      req_rate = 100;
      rsp_rate = 100;
      bursts   = 4 * rd_quota(Cfg, RdSpmvA0);
    end
    if (mode == ModeRate) begin
      clients = '0;
      for (int c = RdMetaRow; c <= RdYOld; c++) clients[c] = 1'b1;
      bursts   = 32'hFFFF_FFFF;
      req_rate = 100;
      rsp_rate = 100;
    end
    for (int c = 0; c < NumClients; c++) limit[c] = bursts;
    if (mode == ModeSlotHold || mode == ModeIdReuse) begin
      clients = '0;
      clients[RdConvert0] = 1'b1;
      clients[RdVecX] = 1'b1;
      clients[RdVecY] = 1'b1;
      req_rate = 100;
      rsp_rate = 100;
      for (int c = 0; c < NumClients; c++) limit[c] = 0;
    end
    if (mode == ModeIdReuse) begin
      fixed_len[RdVecX] = 2'd0;
      fixed_len[RdVecY] = 2'd0;
    end

    wait_cycles(5);
    rst_n <= 1'b1;
    wait_cycles(2);

    case (mode)
      ModeCollide: run_collide();
      ModeRate: run_rate();
      ModeKillHeld: run_kill_held();
      ModeSlotHold: run_slot_hold();
      ModeIdReuse: run_id_reuse();
      default: run_random();
    endcase

    // drain and idle
    idle_wait = 0;
    while (total_outstanding() != 0 || !idle) begin
      @(posedge clk);
      idle_wait++;
      if (total_outstanding() == 0 && idle_wait > DrainIdleBound + 1 &&
          tb_cycle > last_r_cycle() + DrainIdleBound) begin
        $fatal(1, "drain: not idle after every burst returned");
      end
    end
    for (int c = 0; c < NumClients; c++) begin
      if (clients[c]) begin
        $display("client %0d: %0d bursts issued, %0d returned in order", c, issued[c],
                 delivered[c]);
      end
    end
    if (tb_err_permille != 0 && err_bursts_seen != 0 && err_events == 0) begin
      $fatal(1, "%0d bursts returned with errors but no error event", err_bursts_seen);
    end
    $display("error bursts returned %0d, error events %0d", err_bursts_seen, err_events);
    if (reuse_at_min != 0) begin
      $display(
          "ids: reissued %0d cycles after RLAST at the earliest (%0d times), %0d with data held",
          reuse_gap_min, reuse_at_min, reuse_held_data);
    end
    $display("PASS");
    $finish;
  end

endmodule
