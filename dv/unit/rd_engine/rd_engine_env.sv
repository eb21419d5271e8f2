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

  typedef enum int {
    ModeRandom,
    ModeCollide,
    ModeRate,
    ModeKillHeld
  } mode_e;

  typedef struct {
    axi_addr_t   addr;
    int unsigned len;
  } burst_rec_t;

  // dut ports
  logic                             rst_n;
  logic                             kill;
  logic                             idle;
  logic                             err_valid;
  irz_err_t                         err;
  logic            [NumClients-1:0] req_valid;
  logic            [NumClients-1:0] req_ready;
  irz_rd_req_t                      req             [NumClients];
  logic            [NumClients-1:0] rsp_valid;
  logic            [NumClients-1:0] rsp_ready;
  irz_rd_rsp_t                      rsp             [NumClients];
  axi_rd_req_t                      axi_req         [  NumPorts];
  axi_rd_rsp_t                      axi_rsp         [  NumPorts];

  // memory side
  int unsigned                      mem_outstanding [  NumPorts];
  longint unsigned                  mem_beats       [  NumPorts];
  longint unsigned                  mem_last_beat   [  NumPorts];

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
  burst_rec_t                       expect_q        [NumClients] [$];
  int unsigned                      beat_pos        [NumClients];
  int unsigned                      issued          [NumClients];
  int unsigned                      delivered       [NumClients];
  longint unsigned                  beats_out       [NumClients];
  longint unsigned                  seq_granule     [NumClients];
  longint unsigned                  err_bursts_seen;
  longint unsigned                  err_events;
  longint unsigned                  kill_start;
  bit                               kill_prev;

  irz_rd_engine #(
      .Cfg       (Cfg),
      .axi_req_t (axi_rd_req_t),
      .axi_rsp_t (axi_rd_rsp_t),
      .NumClients(NumClients)
  ) u_dut (
      .clk_i      (clk),
      .rst_ni     (rst_n),
      .kill_i     (kill),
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
      if (clients[c] && ((generate_on && issued[c] < bursts) || expect_q[c].size() != 0 ||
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
      ModeCollide: begin
        r.addr = base + axi_addr_t'(seq_granule[c] * GranuleBytes * NumPorts);
        r.len  = 2'd3;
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
          if (clients[c] && generate_on && issued[c] + 32'(req_valid[c] && req_ready[c]) < bursts &&
              $urandom_range(
                  99
              ) < req_rate) begin
            req[c] <= next_request(c);
            req_valid[c] <= 1'b1;
          end else begin
            req_valid[c] <= 1'b0;
          end
        end
        rsp_ready[c] <= !rsp_hold && ($urandom_range(99) < rsp_rate);
      end
    end
  end

  // interface checks
  always @(posedge clk) begin
    if (run) begin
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
    kill_start = tb_cycle + 1;
    kill <= 1'b1;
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
    kill <= 1'b0;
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
    kill = 1'b0;
    req_valid = '0;
    rsp_ready = '0;
    generate_on = 1'b0;
    rsp_hold = 1'b0;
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
    end
    wait (run === 1'b1);

    if (!$value$plusargs("mode=%s", mode_name)) mode_name = "random";
    mode = (mode_name == "collide") ? ModeCollide :
        (mode_name == "rate") ? ModeRate : (mode_name == "kill_held") ? ModeKillHeld : ModeRandom;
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

    wait_cycles(5);
    rst_n <= 1'b1;
    wait_cycles(2);

    case (mode)
      ModeCollide: run_collide();
      ModeRate: run_rate();
      ModeKillHeld: run_kill_held();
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
    $display("PASS");
    $finish;
  end

endmodule
