// the models keep their queues and tables in blocking variables shared by several processes, and
// mix int counts with 64-bit addresses
/* verilator lint_off BLKSEQ */
/* verilator lint_off MULTIDRIVENPROC */
/* verilator lint_off WIDTHEXPAND */
/* verilator lint_off PROCASSINIT */
module wr_engine_env #(
    parameter irz_pkg::irz_cfg_t Cfg = irz_pkg::IrzDefaultCfg,
    parameter string CfgName = "default"
);

  import irz_pkg::*;
  import wr_engine_tb_pkg::*;

  localparam int unsigned NumClients = NumWrClients;
  localparam int unsigned NumPorts = Cfg.NumWrPorts;
  localparam longint unsigned DataArea = 64'h0000_0001_0000_0000;
  localparam longint unsigned RecArea = 64'h0000_0100_0000_0000;
  localparam int unsigned KillDrainBound = 40000;

  // beats a port can hold between acceptance and the W handshake, and bursts between acceptance
  // and the AW handshake
  localparam int unsigned PortBeatRoom = irz_wr_engine_pkg::BeatBufDepth +
      irz_wr_engine_pkg::WOutDepth;
  localparam int unsigned PortBurstRoom = irz_wr_engine_pkg::AwQueueDepth;
  localparam int unsigned MergeHold = irz_wr_engine_pkg::MergeHold;

  // settings
  string                            cfg_name;
  bit                               selected;
  int                               seed;
  int                               num_cmds;
  int                               bursts_per_client;
  int                               oob_pct;
  int                               unstrobed_pct;
  int                               err_pct;
  int                               kill_pct;
  int                               reset_pct;
  int                               rec_pct;
  int                               aw_stall_pct;
  int                               w_stall_pct;
  int                               valid_pct;
  int                               latency;
  int                               jitter;
  int                               fixed_len;
  int                               full_strb;
  int                               affinity;
  int                               min_rate;
  int                               w_after_aw;
  int                               stripe;
  int                               w_hold;
  int                               aw_hold;
  int                               hold_period;
  int                               expect_full;
  int                               expect_aw_full;
  int                               min_wraps;
  int                               kill_full;
  int                               walk;
  int                               active_clients;
  int                               gap_max;
  int                               touch;
  int                               kill_full_delay;
  int                               min_kill_full;
  longint unsigned                  max_cycles;

  logic                             clk;
  logic                             rst_n;
  longint unsigned                  cycle = 0;

  // dut signals
  logic                             cmd_start;
  irz_cmd_t                         cmd;
  logic                             kill_cmd;
  logic                             kill;
  logic                             idle;
  logic                             err_valid;
  irz_err_t                         err;
  logic            [NumClients-1:0] beat_valid;
  logic            [NumClients-1:0] beat_ready;
  irz_wr_beat_t                     beat              [NumClients];
  logic                             rec_valid;
  logic                             rec_ready;
  irz_rec_req_t                     rec;
  logic                             rec_done;
  logic                             rec_err;
  logic                             rec_idle;
  axi_wr_req_t                      axi_req           [  NumPorts];
  axi_wr_rsp_t                      axi_rsp           [  NumPorts];

  irz_wr_engine #(
      .Cfg       (Cfg),
      .axi_req_t (axi_wr_req_t),
      .axi_rsp_t (axi_wr_rsp_t),
      .NumClients(NumClients)
  ) u_dut (
      .clk_i       (clk),
      .rst_ni      (rst_n),
      .cmd_start_i (cmd_start),
      .cmd_i       (cmd),
      .kill_i      (kill_cmd),
      .idle_o      (idle),
      .err_valid_o (err_valid),
      .err_o       (err),
      .beat_valid_i(beat_valid),
      .beat_ready_o(beat_ready),
      .beat_i      (beat),
      .rec_valid_i (rec_valid),
      .rec_ready_o (rec_ready),
      .rec_i       (rec),
      .rec_done_o  (rec_done),
      .rec_err_o   (rec_err),
      .rec_idle_o  (rec_idle),
      .axi_req_o   (axi_req),
      .axi_rsp_i   (axi_rsp)
  );

  // the engine and its clients see kill through their boundary registers, one cycle after the
  // command processor raises it
  always @(posedge clk) begin
    kill <= kill_cmd;
  end

  // scoreboard state
  byte unsigned            mem               [longint unsigned];
  byte unsigned            exp_mem           [longint unsigned];
  wr_burst                 pend              [longint unsigned];
  bit              [255:0] rec_pend          [longint unsigned];
  bit              [  1:0] rec_resp          [longint unsigned];
  int                      exp_err           [longint unsigned];
  longint unsigned         rec_order         [         $];
  wr_burst                 client_q          [NumClients]       [$];
  int                      beat_idx          [NumClients];
  int                      data_inflight     [  NumPorts];
  int                      errors_seen;
  int                      errors_expected;
  bit                      rec_enable;
  longint unsigned         rec_next;
  int                      stat_bursts;
  int                      stat_bounds;
  int                      stat_werr;
  int                      stat_records;
  int                      stat_rec_err;
  int                      stat_kills;
  int                      stat_resets;
  int                      stat_kill_busy;
  int                      stat_kill_partial;
  int                      stat_kill_full;
  int                      stat_data_aws;
  int                      stat_merged_aws;
  int                      stat_joined;
  int                      stat_region_meets;
  int                      join_gap_max;
  int                      split_gap_min;
  int                      gap_left          [NumClients];

  // memory model state
  aw_entry_t               aw_q              [  NumPorts]       [$];
  w_entry_t                w_q               [  NumPorts]       [$];
  b_entry_t                b_q               [  NumPorts]       [$];
  longint unsigned         b_addr_q          [  NumPorts]       [$];
  longint unsigned         last_due          [  NumPorts];
  longint unsigned         w_beats           [  NumPorts];
  longint unsigned         w_first           [  NumPorts];
  longint unsigned         w_last            [  NumPorts];
  int                      hold_offset       [  NumPorts];

  // bursts and records in the order in which each port took them, until their AW, and the client
  // bursts that each accepted AW covers, in AW order
  wr_burst                 port_q            [  NumPorts]       [$];
  wr_burst                 member_q          [  NumPorts]       [$];

  // occupancy of each port, counted from the handshakes
  int                      held_beats        [  NumPorts];
  int                      held_bursts       [  NumPorts];
  int                      peak_beats        [  NumPorts];
  int                      peak_bursts       [  NumPorts];
  int                      full_stalls       [  NumPorts];

  function automatic int urand(int n);
    return (n <= 0) ? 0 : int'($urandom % n);
  endfunction

  function automatic bit [511:0] rand_data();
    bit [511:0] value;
    for (int i = 0; i < 16; i++) begin
      value[i*32+:32] = $urandom;
    end
    return value;
  endfunction

  function automatic int port_of(longint unsigned addr);
    return int'((addr >> 8) & (NumPorts - 1));
  endfunction

  function automatic bit is_record(longint unsigned addr);
    return addr >= RecArea;
  endfunction

  function automatic bit byte_inside(longint unsigned addr, int region);
    if (region >= NumRegions) begin
      return 1'b0;
    end
    return cmd.region[region].valid && addr >= cmd.region[region].base &&
        addr <= cmd.region[region].limit;
  endfunction

  // expected image
  function automatic void expect_burst(wr_burst b);
    for (int i = 0; i <= b.len; i++) begin
      for (int j = 0; j < BeatBytes; j++) begin
        if (b.strb[i][j]) begin
          exp_mem[b.addr+64*i+j] = b.data[i][8*j+:8];
        end
      end
    end
  endfunction

  function automatic void unexpect_burst(wr_burst b);
    for (int i = 0; i <= b.len; i++) begin
      for (int j = 0; j < BeatBytes; j++) begin
        if (b.strb[i][j]) begin
          exp_mem.delete(b.addr + 64 * i + j);
        end
      end
    end
  endfunction

  function automatic void on_burst_accepted(wr_burst b);
    stat_bursts++;
    if (b.in_region) begin
      if (pend.exists(b.addr)) begin
        $fatal(1, "tb: two live bursts at %h", b.addr);
      end
      pend[b.addr] = b;
      expect_burst(b);
    end else begin
      exp_err[b.addr] = exp_err.exists(b.addr) ? exp_err[b.addr] + 1 : 1;
      errors_expected++;
    end
  endfunction

  function automatic bit is_dropped(wr_burst b);
    return !b.record && !b.in_region;
  endfunction

  // a burst continues another when it could join it on the port: both data bursts of one region,
  // the second starting where the first ends, inside one granule
  function automatic bit continues(wr_burst first, wr_burst next);
    longint unsigned follow;
    follow = first.addr + 64'(64 * (first.len + 1));
    return !first.record && !next.record && next.region == first.region && next.addr == follow &&
        (next.addr >> 8) == (first.addr >> 8);
  endfunction

  // bursts a port holds before their AW, each run of bursts that could have joined counted once,
  // which never exceeds the port's own count
  function automatic int port_groups(int p);
    wr_burst open;
    wr_burst entry;
    int count;
    count = 0;
    open  = null;
    for (int i = 0; i < port_q[p].size(); i++) begin
      entry = port_q[p][i];
      if (is_dropped(entry)) begin
        if (open != null && !continues(open, entry)) begin
          open = null;
        end
        continue;
      end
      if (open == null || !continues(open, entry)) begin
        count++;
      end
      open = entry.record ? null : entry;
    end
    return count;
  endfunction

  // a burst that would continue the burst before it on the port, but in another region
  function automatic void count_region_meet(int p, wr_burst b);
    wr_burst prior;
    for (int i = port_q[p].size() - 1; i >= 0; i--) begin
      prior = port_q[p][i];
      if (is_dropped(prior)) begin
        continue;
      end
      if (b.in_region && !prior.record && b.region != prior.region &&
          b.addr == prior.addr + 64'(64 * (prior.len + 1)) && (b.addr >> 8) == (prior.addr >> 8))
      begin
        stat_region_meets++;
      end
      return;
    end
  endfunction

  // a burst cut by a kill leaves the port's order
  function automatic void drop_entry(int p, wr_burst b);
    for (int i = port_q[p].size() - 1; i >= 0; i--) begin
      if (port_q[p][i] == b) begin
        port_q[p].delete(i);
        return;
      end
    end
  endfunction

  // The client bursts that a data AW covers: the next burst the port took at the AW address, then
  // bursts that continue it, until the AW length is reached. A dropped burst between two of them
  // must continue the first, because any other burst closes an open burst. Returns their number.
  function automatic int take_members(int p, longint unsigned addr, int len);
    wr_burst last;
    wr_burst entry;
    int beats;
    int parts;
    int taken;
    int gap;
    while (port_q[p].size() != 0 && is_dropped(
        port_q[p][0]
    )) begin
      void'(port_q[p].pop_front());
    end
    if (port_q[p].size() == 0) begin
      $fatal(1, "tb: aw at %h on port %0d with no burst waiting", addr, p);
    end
    last = port_q[p][0];
    if (last.record || last.addr != addr || last.last_cycle == 0) begin
      $fatal(1, "tb: aw at %h on port %0d, next burst %s at %h%s", addr, p,
             last.record ? "a record" : "data", last.addr,
             (last.last_cycle == 0) ? " not yet complete" : "");
    end
    member_q[p].push_back(last);
    beats = last.len + 1;
    parts = 1;
    taken = 1;
    while (beats < len + 1) begin
      if (taken >= port_q[p].size()) begin
        $fatal(1, "tb: aw at %h len %0d on port %0d covers beats not yet accepted", addr, len, p);
      end
      entry = port_q[p][taken];
      taken++;
      if (entry.record) begin
        $fatal(1, "tb: record at %h inside the data aw at %h len %0d", entry.addr, addr, len);
      end
      if (is_dropped(entry)) begin
        if (!continues(last, entry)) begin
          $fatal(1, "tb: aw at %h len %0d spans the refused burst at %h", addr, len, entry.addr);
        end
        continue;
      end
      if (entry.region != last.region) begin
        $fatal(1, "tb: aw at %h len %0d spans regions %0d and %0d", addr, len, last.region,
               entry.region);
      end
      if (!continues(last, entry) || entry.last_cycle == 0) begin
        $fatal(1, "tb: aw at %h len %0d covers %h, which does not continue %h", addr, len,
               entry.addr, last.addr);
      end
      gap = int'(entry.first_cycle - last.last_cycle);
      if (gap > MergeHold + 2) begin
        $fatal(1, "tb: burst at %h joined the aw at %h %0d cycles after %h", entry.addr, addr, gap,
               last.addr);
      end
      if (gap > join_gap_max) begin
        join_gap_max = gap;
      end
      member_q[p].push_back(entry);
      beats += entry.len + 1;
      parts++;
      last = entry;
    end
    if (beats != len + 1) begin
      $fatal(1, "tb: aw at %h len %0d ends inside the burst at %h len %0d", addr, len, last.addr,
             last.len);
    end
    for (int i = 0; i < taken; i++) begin
      void'(port_q[p].pop_front());
    end

    // a burst that continues the last one closely enough must have joined it
    for (int i = 0; i < port_q[p].size(); i++) begin
      entry = port_q[p][i];
      if (is_dropped(entry) && continues(last, entry)) begin
        continue;
      end
      if (continues(last, entry) && entry.last_cycle != 0) begin
        gap = int'(entry.first_cycle - last.last_cycle);
        if (split_gap_min < 0 || gap < split_gap_min) begin
          split_gap_min = gap;
        end
        if (entry.last_cycle - last.last_cycle <= longint'(MergeHold - 2)) begin
          $fatal(1, "tb: burst at %h continues the aw at %h %0d cycles after it and was not merged",
                 entry.addr, addr, gap);
        end
      end
      break;
    end
    stat_data_aws++;
    if (parts > 1) begin
      stat_merged_aws++;
      stat_joined += parts - 1;
    end
    return parts;
  endfunction

  // clock and watchdog
  initial begin
    clk = 1'b0;
    cfg_name = "default";
    void'($value$plusargs("cfg=%s", cfg_name));
    selected = (cfg_name == CfgName);
    if (selected) begin
      forever #5 clk = ~clk;
    end
  end

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > max_cycles) begin
      $fatal(1, "watchdog: no end after %0d cycles", cycle);
    end
  end

  // clients
  for (genvar c = 0; c < NumClients; c++) begin : gen_client
    always @(posedge clk) begin
      wr_burst b;
      if ($test$plusargs("trace"))
        $display(
            "%0t c%0d v%0b r%0b idx%0d q%0d addr %h",
            $time,
            c,
            beat_valid[c],
            beat_ready[c],
            beat_idx[c],
            client_q[c].size(),
            beat[c].addr
        );
      if (!rst_n) begin
        beat_valid[c] <= 1'b0;
        beat_idx[c] = 0;
        gap_left[c] = 0;
      end else begin
        if (beat_valid[c] && beat_ready[c]) begin
          b = client_q[c][0];
          if (beat_idx[c] == b.len) begin
            on_burst_accepted(b);
            void'(client_q[c].pop_front());
            beat_idx[c] = 0;
            if (gap_max > 0) begin
              gap_left[c] = urand(gap_max + 1);
            end
          end else begin
            beat_idx[c]++;
          end
          beat_valid[c] <= 1'b0;
        end
        if (kill) begin
          client_q[c].delete();
          beat_idx[c] = 0;
          gap_left[c] = 0;
          beat_valid[c] <= 1'b0;
        end else if (beat_valid[c] && !beat_ready[c]) begin
          beat_valid[c] <= 1'b1;
        end else if (gap_left[c] != 0) begin
          gap_left[c]--;
        end else if (client_q[c].size() != 0 && urand(100) < valid_pct) begin
          b = client_q[c][0];
          beat_valid[c] <= 1'b1;
          beat[c].data  <= b.data[beat_idx[c]];
          beat[c].strb  <= b.strb[beat_idx[c]];
          beat[c].last  <= (beat_idx[c] == b.len);
          if (beat_idx[c] == 0) begin
            beat[c].addr <= b.addr;
            beat[c].len <= 2'(b.len);
            beat[c].region <= irz_region_e'(b.region);
          end else begin
            // only the first beat carries the burst fields
            beat[c].addr <= {$urandom, $urandom};
            beat[c].len <= 2'($urandom);
            beat[c].region <= irz_region_e'($urandom);
          end
        end
      end
    end
  end

  // records
  always @(posedge clk) begin
    bit [255:0] data;
    longint unsigned addr;
    if (rst_n && rec_idle && rec_order.size() != (rec_done ? 1 : 0)) begin
      $fatal(1, "tb: rec_idle with %0d records open", rec_order.size());
    end
    if (rst_n && rec_done) begin
      if (rec_order.size() == 0) begin
        $fatal(1, "tb: rec_done without a record");
      end
      addr = rec_order.pop_front();
      if (!rec_resp.exists(addr)) begin
        $fatal(1, "tb: rec_done for %h before its b response", addr);
      end
      if (rec_err != rec_resp[addr][1]) begin
        $fatal(1, "tb: rec_err %0b for %h, response %0d", rec_err, addr, rec_resp[addr]);
      end
      rec_resp.delete(addr);
    end
    if (!rst_n) begin
      rec_valid <= 1'b0;
    end else begin
      if (rec_valid && rec_ready) begin
        for (int j = 0; j < RecordBytes; j++) begin
          exp_mem[rec.addr+j] = rec.data[8*j+:8];
        end
        rec_pend[rec.addr] = rec.data;
        rec_order.push_back(rec.addr);
        stat_records++;
      end
      if (!(rec_valid && !rec_ready) && rec_enable && urand(100) < rec_pct) begin
        for (int i = 0; i < 8; i++) begin
          data[i*32+:32] = $urandom;
        end
        rec_valid <= 1'b1;
        rec.addr  <= RecArea + 32 * rec_next;
        rec.data  <= data;
        rec_next++;
      end else if (!(rec_valid && !rec_ready)) begin
        rec_valid <= 1'b0;
      end
    end
  end

  // error events
  always @(posedge clk) begin
    if (rst_n && err_valid) begin
      errors_seen++;
      if (!exp_err.exists(err.addr)) begin
        $fatal(1, "tb: unexpected error %0d at %h", err.code, err.addr);
      end
      if (err.code == StatusBounds) begin
        stat_bounds++;
      end else if (err.code == StatusWriteError) begin
        stat_werr++;
      end else begin
        $fatal(1, "tb: error code %0d", err.code);
      end
      exp_err[err.addr]--;
      if (exp_err[err.addr] == 0) begin
        exp_err.delete(err.addr);
      end
    end
  end

  // reset and idle checks; the engine's flops behind its reset stage may see no falling reset edge
  // at the start of simulation and take their reset values only at the first clock edge
  always @(posedge clk) begin
    if (cycle == 0) begin
    end else if (!rst_n) begin
      if (beat_ready != '0 || rec_ready || err_valid || rec_done) begin
        $fatal(1, "tb: ready or valid high in reset");
      end
      for (int p = 0; p < NumPorts; p++) begin
        if (axi_req[p].aw_valid || axi_req[p].w_valid || axi_req[p].b_ready) begin
          $fatal(1, "tb: axi valid or ready high in reset on port %0d", p);
        end
      end
    end else if (idle) begin
      for (int p = 0; p < NumPorts; p++) begin
        if (data_inflight[p] != 0) begin
          $fatal(1, "tb: idle with %0d data bursts open on port %0d", data_inflight[p], p);
        end
      end
    end
  end

  // port occupancy
  // The handshakes are sampled on the falling edge, where the queues of the clients and the
  // memory model are stable. Out-of-bounds bursts are not counted, because their drop is not seen
  // at the ports, so the counts never run ahead of the engine. They stay in the port's order,
  // where they can close an open burst. The burst count takes bursts that could have joined as
  // one, and an AW handshake ends one run of them; the memory model removes its bursts from the
  // order at the next rising edge.
  always @(negedge clk) begin
    wr_burst b;
    int p;
    if (cycle == 0) begin
      // before the first clock edge, and always in the environment that is not selected
    end else if (!rst_n) begin
      for (int i = 0; i < NumPorts; i++) begin
        held_beats[i]  = 0;
        held_bursts[i] = 0;
        port_q[i].delete();
      end
    end else begin
      for (int c = 0; c < NumClients; c++) begin
        if (client_q[c].size() == 0) begin
          continue;
        end
        b = client_q[c][0];
        p = port_of(b.addr);
        if (kill && beat_idx[c] != 0) begin
          if (b.in_region) begin
            held_beats[p] -= beat_idx[c];
          end
          drop_entry(p, b);
        end
        if (beat_valid[c] && beat_ready[c]) begin
          if (b.in_region) begin
            held_beats[p]++;
          end
          if (beat_idx[c] == 0) begin
            b.first_cycle = cycle;
            b.last_cycle  = 0;
            count_region_meet(p, b);
            port_q[p].push_back(b);
          end
          if (beat_idx[c] == b.len) begin
            b.last_cycle = cycle;
          end
        end
        if (beat_valid[c] && !beat_ready[c] && !kill && held_beats[p] == PortBeatRoom) begin
          full_stalls[p]++;
        end
      end
      // a record is counted where it leaves the record boundary register for its port
      if (u_dut.rec_valid && u_dut.rec_ready) begin
        p = port_of(u_dut.rec.addr);
        held_beats[p]++;
        b = new;
        b.record = 1'b1;
        b.in_region = 1'b1;
        b.addr = u_dut.rec.addr;
        b.region = -1;
        b.first_cycle = cycle;
        b.last_cycle = cycle;
        port_q[p].push_back(b);
      end
      for (int i = 0; i < NumPorts; i++) begin
        if (axi_req[i].w_valid && axi_rsp[i].w_ready) begin
          held_beats[i]--;
        end
        held_bursts[i] = port_groups(i) - ((axi_req[i].aw_valid && axi_rsp[i].aw_ready) ? 1 : 0);
        if (held_beats[i] < 0 || held_bursts[i] < 0) begin
          $fatal(1, "tb: port %0d sent more W beats or AWs than were accepted", i);
        end
        if (held_beats[i] > PortBeatRoom) begin
          $fatal(1, "tb: port %0d holds %0d beats before W, room for %0d", i, held_beats[i],
                 PortBeatRoom);
        end
        if (held_bursts[i] > PortBurstRoom) begin
          $fatal(1, "tb: port %0d holds %0d bursts before AW, room for %0d", i, held_bursts[i],
                 PortBurstRoom);
        end
        if (held_beats[i] > peak_beats[i]) begin
          peak_beats[i] = held_beats[i];
        end
        if (held_bursts[i] > peak_bursts[i]) begin
          peak_bursts[i] = held_bursts[i];
        end
      end
    end
  end

  // axi write memory model, one per port
  for (genvar p = 0; p < NumPorts; p++) begin : gen_mem
    always @(posedge clk) begin
      aw_entry_t aw;
      w_entry_t w;
      b_entry_t bresp;
      wr_burst b;
      longint unsigned addr;
      longint unsigned due;
      int aw_beat;
      bit aw_open;
      bit w_open;
      if (!rst_n) begin
        aw_q[p].delete();
        member_q[p].delete();
        w_q[p].delete();
        b_q[p].delete();
        b_addr_q[p].delete();
        axi_rsp[p] <= '0;
        data_inflight[p] = 0;
        last_due[p] = 0;
      end else begin
        // aw
        if (axi_req[p].aw_valid && axi_rsp[p].aw_ready) begin
          aw.addr  = axi_req[p].aw.addr;
          aw.len   = int'(axi_req[p].aw.len);
          aw.parts = 0;
          aw.resp  = AxiRespOkay;
          if (axi_req[p].aw.size != AxiSize64B || axi_req[p].aw.burst != AxiBurstIncr ||
              axi_req[p].aw.cache != 4'b0011 || axi_req[p].aw.prot != '0 ||
              axi_req[p].aw.lock || axi_req[p].aw.qos != '0 || axi_req[p].aw.region != '0 ||
              axi_req[p].aw.len > 3) begin
            $fatal(1, "tb: aw attributes on port %0d", p);
          end
          if (aw.addr[5:0] != 0 || ((aw.addr >> 6) & 3) + aw.len > 3 || port_of(aw.addr) != p) begin
            $fatal(1, "tb: aw address %h len %0d on port %0d", aw.addr, aw.len, p);
          end
          if (urand(100) < err_pct) begin
            aw.resp = (urand(2) != 0) ? AxiRespSlverr : AxiRespDecerr;
          end
          if (is_record(aw.addr)) begin
            if (aw.len != 0 || !rec_pend.exists(
                    aw.addr & ~64'd63
                ) && !rec_pend.exists(
                    (aw.addr & ~64'd63) + 32
                )) begin
              $fatal(1, "tb: unknown record write at %h", aw.addr);
            end
            while (port_q[p].size() != 0 && is_dropped(
                port_q[p][0]
            )) begin
              void'(port_q[p].pop_front());
            end
            if (port_q[p].size() == 0 || !port_q[p][0].record ||
                (port_q[p][0].addr & ~64'd63) != aw.addr) begin
              $fatal(1, "tb: record aw at %h on port %0d out of order", aw.addr, p);
            end
            void'(port_q[p].pop_front());
          end else begin
            if (idle) begin
              $fatal(1, "tb: data aw at %h while idle", aw.addr);
            end
            aw.parts = take_members(p, aw.addr, aw.len);
            for (int i = member_q[p].size() - aw.parts; i < member_q[p].size(); i++) begin
              if (!pend.exists(
                      member_q[p][i].addr
                  ) || pend[member_q[p][i].addr] != member_q[p][i]) begin
                $fatal(1, "tb: aw at %h covers %h, which is not an accepted in-region burst",
                       aw.addr, member_q[p][i].addr);
              end
              if (aw.resp != AxiRespOkay) begin
                unexpect_burst(member_q[p][i]);
              end
            end
            if (aw.resp != AxiRespOkay) begin
              exp_err[aw.addr] = exp_err.exists(aw.addr) ? exp_err[aw.addr] + 1 : 1;
              errors_expected++;
            end
            data_inflight[p]++;
          end
          aw_q[p].push_back(aw);
        end

        // w
        if (axi_req[p].w_valid && axi_rsp[p].w_ready) begin
          w.data = axi_req[p].w.data;
          w.strb = axi_req[p].w.strb;
          w.last = axi_req[p].w.last;
          w_q[p].push_back(w);
          w_beats[p]++;
          if (w_first[p] == 0) begin
            w_first[p] = cycle;
          end
          w_last[p] = cycle;
        end

        // b
        if (axi_rsp[p].b_valid && axi_req[p].b_ready) begin
          addr  = b_addr_q[p].pop_front();
          bresp = b_q[p].pop_front();
          if (is_record(addr)) begin
            rec_resp[addr] = bresp.resp;
            if (bresp.resp[1]) begin
              stat_rec_err++;
            end
          end else begin
            data_inflight[p]--;
          end
        end

        // complete bursts whose beats have all arrived
        while (aw_q[p].size() != 0 && w_q[p].size() > aw_q[p][0].len) begin
          aw = aw_q[p].pop_front();
          if (is_record(aw.addr)) begin
            w = w_q[p].pop_front();
            addr = (w.strb == {32'hffff_ffff, 32'h0}) ? aw.addr + 32 : aw.addr;
            if (!w.last || !rec_pend.exists(
                    addr
                ) || w.strb != ((addr[5]) ? {32'hffff_ffff, 32'h0} : {32'h0, 32'hffff_ffff}) ||
                    w.data[(addr[5]?256 : 0)+:256] != rec_pend[addr]) begin
              $fatal(1, "tb: record write at %h does not match", addr);
            end
            if (aw.resp == AxiRespOkay) begin
              for (int j = 0; j < RecordBytes; j++) begin
                mem[addr+j] = w.data[(addr[5]?256 : 0)+8*j+:8];
              end
            end else begin
              for (int j = 0; j < RecordBytes; j++) begin
                exp_mem.delete(addr + j);
              end
            end
            rec_pend.delete(addr);
          end else begin
            // the beats of each client burst of the aw in turn, WLAST on the last of all
            addr = aw.addr;
            aw_beat = 0;
            for (int part = 0; part < aw.parts; part++) begin
              b = member_q[p].pop_front();
              for (int i = 0; i <= b.len; i++) begin
                w = w_q[p].pop_front();
                if (w.last != (aw_beat == aw.len)) begin
                  $fatal(1, "tb: wlast %0b on beat %0d of the aw at %h", w.last, aw_beat, addr);
                end
                if (w.strb != b.strb[i]) begin
                  $fatal(1, "tb: strobes %h, expected %h, beat %0d of %h in the aw at %h", w.strb,
                         b.strb[i], i, b.addr, addr);
                end
                for (int j = 0; j < BeatBytes; j++) begin
                  if (w.strb[j]) begin
                    if (w.data[8*j+:8] != b.data[i][8*j+:8]) begin
                      $fatal(1, "tb: data byte %0d of beat %0d of %h in the aw at %h", j, i,
                             b.addr, addr);
                    end
                    if (!byte_inside(b.addr + 64 * i + j, b.region)) begin
                      $fatal(1, "tb: byte %h written outside region %0d", b.addr + 64 * i + j,
                             b.region);
                    end
                    if (aw.resp == AxiRespOkay) begin
                      mem[b.addr+64*i+j] = w.data[8*j+:8];
                    end
                  end
                end
                aw_beat++;
              end
              pend.delete(b.addr);
            end
          end
          due = cycle + longint'(latency) + longint'(urand(jitter + 1));
          if (due <= last_due[p]) begin
            due = last_due[p] + 1;
          end
          last_due[p] = due;
          bresp.due   = due;
          bresp.resp  = aw.resp;
          b_q[p].push_back(bresp);
          b_addr_q[p].push_back(addr);
        end

        // next cycle's handshake signals, with ready held low for the first part of each period
        aw_open = ((cycle + hold_offset[p]) % hold_period) >= aw_hold;
        w_open  = ((cycle + hold_offset[p]) % hold_period) >= w_hold;
        axi_rsp[p].aw_ready <= aw_open && (urand(100) >= aw_stall_pct);
        if (w_after_aw != 0) begin
          axi_rsp[p].w_ready <= w_open && (aw_q[p].size() != 0) && (urand(100) >= w_stall_pct);
        end else begin
          axi_rsp[p].w_ready <= w_open && (urand(100) >= w_stall_pct);
        end
        if (b_q[p].size() != 0 && b_q[p][0].due <= cycle + 1) begin
          axi_rsp[p].b_valid <= 1'b1;
          axi_rsp[p].b.id <= '0;
          axi_rsp[p].b.resp <= b_q[p][0].resp;
        end else begin
          axi_rsp[p].b_valid <= 1'b0;
        end
      end
    end
  end

  // stimulus
  longint unsigned area_next;
  longint unsigned cursor[NumClients][NumRegions];
  longint unsigned stripe_lo[NumClients][NumRegions];
  longint unsigned stripe_end[NumClients][NumRegions];

  task automatic setup_command();
    longint unsigned span;
    longint unsigned size;
    span = 64'(stripe) * active_clients;
    for (int r = 0; r < NumRegions; r++) begin
      cmd.region[r].valid = 1'b1;
      cmd.region[r].base = area_next + 64'(urand(3) == 0 ? 0 : urand(256));
      size = (urand(4) == 0) ? 64'(stripe + urand(int'(span) - stripe)) : span;
      size = size - 64'(urand(256));
      if (touch != 0 && r == 0) begin
        // region 0 ends on a beat boundary, mostly inside a granule, and region 1 starts there
        size = size - ((cmd.region[r].base + size) & 64'd63);
      end
      if (touch != 0 && r == 1) begin
        cmd.region[r].base = cmd.region[0].limit + 1;
      end
      cmd.region[r].limit = cmd.region[r].base + size - 1;
      for (int c = 0; c < NumClients; c++) begin
        longint unsigned lo;
        longint unsigned hi;
        lo = (cmd.region[r].base & ~64'd255) + 64'(c) * 64'(stripe);
        hi = lo + 64'(stripe);
        if (lo < cmd.region[r].base) begin
          lo = cmd.region[r].base;
        end
        if (hi > cmd.region[r].limit + 1 || (walk != 0 && c == active_clients - 1)) begin
          hi = cmd.region[r].limit + 1;
        end
        if (c >= active_clients) begin
          hi = lo;
        end
        cursor[c][r] = lo & ~64'd63;
        stripe_lo[c][r] = lo;
        stripe_end[c][r] = (hi > lo) ? hi : lo;
        // some clients start near the end of their stripe to reach the upper edge
        if (hi > lo + 512 && urand(3) == 0) begin
          cursor[c][r] = (hi - 64'(64 * (1 + urand(6)))) & ~64'd63;
        end
      end
      area_next = (cmd.region[r].base + span + 64'd16384) & ~64'd4095;
    end
    if (oob_pct > 0 && urand(4) == 0) begin
      cmd.region[2].valid = 1'b0;
    end
    cmd.desc  = {$urandom, $urandom, $urandom, $urandom};
    cmd.queue = 4'($urandom);
    cmd.seq   = $urandom;
  endtask

  function automatic void clip_strobes(wr_burst b, int c);
    longint unsigned lo;
    longint unsigned hi;
    lo = stripe_lo[c][b.region];
    hi = stripe_end[c][b.region];
    for (int i = 0; i <= b.len; i++) begin
      for (int j = 0; j < BeatBytes; j++) begin
        if (b.addr + 64 * i + j < lo || b.addr + 64 * i + j >= hi) begin
          b.strb[i][j] = 1'b0;
        end
      end
    end
  endfunction

  function automatic void fill_beats(wr_burst b);
    int first;
    int last;
    for (int i = 0; i < MaxBeats; i++) begin
      b.data[i] = rand_data();
      if (full_strb != 0) begin
        b.strb[i] = '1;
      end else begin
        case (urand(
            5
        ))
          0, 1: b.strb[i] = '1;
          2: begin
            first = urand(64);
            last = first + urand(64 - first);
            b.strb[i] = '0;
            for (int j = first; j <= last; j++) begin
              b.strb[i][j] = 1'b1;
            end
          end
          3: b.strb[i] = {$urandom, $urandom};
          default: b.strb[i] = (urand(4) == 0) ? '0 : {$urandom, $urandom} | {$urandom, $urandom};
        endcase
      end
    end
  endfunction

  // in-region burst from the client's own stripe; returns null when every stripe is used up
  function automatic wr_burst make_inside(int c);
    wr_burst b;
    int r;
    int room;
    int max_len;
    longint unsigned addr;
    for (int tries = 0; tries < 2 * NumRegions; tries++) begin
      // a walk fills the regions one after the other
      r = (tries < NumRegions && walk == 0) ? urand(NumRegions) : tries % NumRegions;
      if (!cmd.region[r].valid || cursor[c][r] >= stripe_end[c][r]) begin
        continue;
      end
      addr = cursor[c][r];
      room = int'((stripe_end[c][r] - addr + 63) / 64);
      max_len = 3 - int'((addr >> 6) & 3);
      if (max_len > room - 1) begin
        max_len = room - 1;
      end
      b = new;
      b.addr = addr;
      b.region = r;
      b.client = c;
      b.len = (fixed_len >= 0) ? ((fixed_len < max_len) ? fixed_len : max_len) : urand(max_len + 1);
      fill_beats(b);
      clip_strobes(b, c);
      b.in_region  = 1'b1;
      cursor[c][r] = addr + 64'(64 * (b.len + 1));
      if (fixed_len < 0 && urand(4) == 0) begin
        cursor[c][r] += 64'(64 * (1 + urand(3)));
      end
      return b;
    end
    return null;
  endfunction

  function automatic wr_burst make_outside(int c);
    wr_burst b;
    int r;
    longint unsigned byte_addr;
    b = new;
    b.client = c;
    b.in_region = 1'b0;
    fill_beats(b);
    r = urand(2);
    b.region = r;
    case (urand(
        5
    ))
      0: begin
        byte_addr = cmd.region[r].base - 1;
        b.addr = byte_addr & ~64'd63;
        b.len = 0;
        b.strb[0][byte_addr[5:0]] = 1'b1;
      end
      1: begin
        byte_addr = cmd.region[r].limit + 1;
        b.addr = byte_addr & ~64'd63;
        b.len = urand(4 - int'(b.addr[7:6]));
        b.strb[0][byte_addr[5:0]] = 1'b1;
      end
      2: begin
        b.addr = (cmd.region[r].base + 64'd512) & ~64'd63;
        b.len = urand(4 - int'(b.addr[7:6]));
        b.region = 3;
      end
      3: begin
        if (cmd.region[2].valid) begin
          b.addr = (cmd.region[r].base - 64'd4096) & ~64'd63;
          b.len = 0;
          b.strb[0][0] = 1'b1;
        end else begin
          b.addr = (cmd.region[2].base + 64'd256) & ~64'd63;
          b.len = urand(4);
          b.region = 2;
        end
      end
      default: begin
        b.addr = ((cmd.region[r].base + 64'd1024) & ~64'd255) + 64'(64 * (1 + urand(3)));
        b.len  = 4 - int'(b.addr[7:6]) + urand(int'(b.addr[7:6]));
        for (int i = 0; i <= b.len; i++) begin
          b.strb[i] = '1;
        end
      end
    endcase
    if (b.len > 3) begin
      b.len = 3;
    end
    return b;
  endfunction

  // burst without a strobe on a beat that lies wholly outside its region, which must be refused
  // before its AW like any other out-of-bounds burst
  function automatic wr_burst make_outside_unstrobed(int c);
    wr_burst b;
    int r;
    longint unsigned limit;
    b = new;
    b.client = c;
    b.in_region = 1'b0;
    fill_beats(b);
    r = urand(2);
    b.region = r;
    limit = cmd.region[r].limit;
    case (urand(
        4
    ))
      0: begin
        b.addr = (cmd.region[r].base - 64'd4096) & ~64'd63;
        b.len  = urand(4 - int'(b.addr[7:6]));
      end
      1: begin
        b.addr = (cmd.region[r].base & ~64'd63) - 64'd64;
        b.len  = 0;
      end
      2: begin
        b.addr = (limit | 64'd63) + 64'd1;
        b.len  = urand(4 - int'(b.addr[7:6]));
      end
      default: begin
        // last beat of the region strobed, the beats after it without strobes
        b.addr = limit & ~64'd63;
        if (b.addr[7:6] == 2'd3) begin
          b.addr = (limit | 64'd63) + 64'd1;
          b.len  = 0;
        end else begin
          b.len = 1 + urand(3 - int'(b.addr[7:6]));
        end
      end
    endcase
    for (int i = 0; i < MaxBeats; i++) begin
      b.strb[i] = '0;
    end
    if (b.addr <= limit) begin
      b.strb[0][limit[5:0]] = 1'b1;
    end
    return b;
  endfunction

  function automatic void load_clients();
    wr_burst b;
    for (int c = 0; c < active_clients; c++) begin
      for (int n = 0; n < bursts_per_client; n++) begin
        if (oob_pct > 0 && urand(100) < oob_pct) begin
          if (unstrobed_pct > 0 && urand(100) < unstrobed_pct) begin
            b = make_outside_unstrobed(c);
          end else begin
            b = make_outside(c);
          end
        end else begin
          b = make_inside(c);
        end
        if (b == null) begin
          break;
        end
        if (affinity != 0 && port_of(b.addr) != c % NumPorts) begin
          n--;
          continue;
        end
        client_q[c].push_back(b);
      end
    end
  endfunction

  function automatic bit clients_empty();
    for (int c = 0; c < NumClients; c++) begin
      if (client_q[c].size() != 0) begin
        return 1'b0;
      end
    end
    return 1'b1;
  endfunction

  task automatic wait_cycles(int n);
    repeat (n) @(posedge clk);
  endtask

  // the units, the command processor among them, leave reset after their own reset stages
  task automatic wait_reset_stage();
    wait_cycles(UnitResetStages + 1);
  endtask

  task automatic apply_reset();
    wr_burst b;
    rst_n <= 1'b0;
    kill_cmd <= 1'b0;
    wait_cycles(2 + urand(4));
    // bursts not yet written never will be, and records with them
    foreach (pend[a]) begin
      b = pend[a];
      unexpect_burst(b);
    end
    pend.delete();
    foreach (rec_pend[a]) begin
      for (int j = 0; j < RecordBytes; j++) begin
        exp_mem.delete(a + j);
      end
    end
    rec_pend.delete();
    rec_resp.delete();
    rec_order.delete();
    exp_err.delete();
    for (int c = 0; c < NumClients; c++) begin
      client_q[c].delete();
    end
    rst_n <= 1'b1;
    wait_reset_stage();
  endtask

  // cycles that WREADY of a port stays in its hold window, 0 outside it
  function automatic int w_hold_left(int p);
    int phase;
    if (w_hold == 0) begin
      return 0;
    end
    phase = int'((cycle + hold_offset[p]) % hold_period);
    return (phase < w_hold) ? w_hold - phase : 0;
  endfunction

  // a port that holds all the beats it has room for while a client is cut part way through an
  // in-region burst to it, with WREADY held for a while yet, or -1
  function automatic int port_full_mid_burst();
    int p;
    for (int c = 0; c < NumClients; c++) begin
      if (client_q[c].size() == 0 || beat_idx[c] == 0 || !client_q[c][0].in_region) begin
        continue;
      end
      p = port_of(client_q[c][0].addr);
      if (held_beats[p] == PortBeatRoom && w_hold_left(p) > 16) begin
        return p;
      end
    end
    return -1;
  endfunction

  task automatic drain_kill();
    int waited;
    int quiet;
    stat_kills++;
    if (!idle) begin
      stat_kill_busy++;
    end
    for (int c = 0; c < NumClients; c++) begin
      if (beat_idx[c] != 0) begin
        stat_kill_partial++;
      end
    end
    kill_cmd <= 1'b1;
    @(posedge clk);

    // a beat accepted in the cycle in which kill_i rises is not yet seen in idle_o, so idle must
    // hold for a few cycles before the kill ends
    waited = 0;
    quiet  = 0;
    while (quiet < 3) begin
      quiet = idle ? quiet + 1 : 0;
      @(posedge clk);
      waited++;
      if (waited > KillDrainBound) begin
        $fatal(1, "tb: no idle %0d cycles after kill", waited);
      end
    end
    kill_cmd <= 1'b0;
    @(posedge clk);
  endtask

  task automatic run_command(int index);
    int kill_at;
    int full_at;
    int reset_at;
    int err_at;
    int n;
    int seen_before;
    // refused bursts of the last command no longer stand between bursts
    for (int p = 0; p < NumPorts; p++) begin
      for (int i = port_q[p].size() - 1; i >= 0; i--) begin
        if (is_dropped(port_q[p][i])) begin
          port_q[p].delete(i);
        end
      end
    end
    setup_command();
    cmd_start <= 1'b1;
    @(posedge clk);
    cmd_start <= 1'b0;
    seen_before = errors_seen;
    errors_expected = 0;
    load_clients();
    kill_at = (urand(100) < kill_pct) ? 5 + urand(600) : -1;
    reset_at = (urand(100) < reset_pct) ? 5 + urand(600) : -1;
    err_at = -1;
    full_at = -1;
    n = 0;
    forever begin
      @(posedge clk);
      n++;
      if (n == reset_at) begin
        stat_resets++;
        apply_reset();
        wait_cycles(urand(3));
        return;
      end
      if (errors_seen != seen_before && err_at < 0) begin
        err_at = n + urand(16);
      end
      if (kill_full != 0 && full_at < 0 && port_full_mid_burst() >= 0) begin
        full_at = n + urand(kill_full_delay + 1);
      end
      if (n == full_at && port_full_mid_burst() >= 0) begin
        stat_kill_full++;
      end
      if (n == kill_at || n == err_at || n == full_at) begin
        drain_kill();
        break;
      end
      if (clients_empty() && idle && n > 4) begin
        wait_cycles(3);
        if (!clients_empty() || !idle) begin
          continue;
        end
        if (errors_seen != seen_before) begin
          drain_kill();
        end
        break;
      end
    end

    // every accepted in-region burst has been written, unless it took an error
    if (pend.size() != 0) begin
      foreach (pend[a]) begin
        $display("tb: burst at %h not written", a);
      end
      $fatal(1, "tb: command %0d ended with %0d bursts unwritten", index, pend.size());
    end
    if (errors_expected != 0 && errors_seen == seen_before) begin
      $fatal(1, "tb: command %0d expected an error and none was reported", index);
    end
    if (errors_expected == 0 && errors_seen != seen_before) begin
      $fatal(1, "tb: command %0d reported an error without cause", index);
    end
    exp_err.delete();
  endtask

  task automatic compare_memory();
    int mismatches;
    mismatches = 0;
    foreach (mem[a]) begin
      if (!exp_mem.exists(a) || exp_mem[a] != mem[a]) begin
        if (mismatches < 10) begin
          $display("tb: memory %h is %h, expected %s", a, mem[a], exp_mem.exists(a) ? $sformatf
                   ("%h", exp_mem[a]) : "unwritten");
        end
        mismatches++;
      end
    end
    foreach (exp_mem[a]) begin
      if (!mem.exists(a)) begin
        if (mismatches < 10) begin
          $display("tb: memory %h unwritten, expected %h", a, exp_mem[a]);
        end
        mismatches++;
      end
    end
    if (mismatches != 0) begin
      $fatal(1, "tb: %0d memory bytes differ", mismatches);
    end
  endtask

  task automatic check_rate();
    real rate;
    for (int p = 0; p < NumPorts; p++) begin
      rate = real'(w_beats[p]) / real'(w_last[p] - w_first[p] + 1);
      $display("tb: port %0d carried %0d w beats in %0d cycles, %.3f beats per cycle", p,
               w_beats[p], w_last[p] - w_first[p] + 1, rate);
      if (min_rate > 0 && rate * 1000.0 < real'(min_rate)) begin
        $fatal(1, "tb: port %0d rate %.3f below %.3f", p, rate, real'(min_rate) / 1000.0);
      end
    end
  endtask

  task automatic check_occupancy();
    for (int p = 0; p < NumPorts; p++) begin
      $display("tb: port %0d held at most %0d beats and %0d bursts, %0d client stalls while full",
               p, peak_beats[p], peak_bursts[p], full_stalls[p]);
      if (aw_q[p].size() != 0 || w_q[p].size() != 0) begin
        $fatal(1, "tb: port %0d ended with %0d aw and %0d w left over", p, aw_q[p].size(),
               w_q[p].size());
      end
      if (expect_full != 0 && (peak_beats[p] != PortBeatRoom || full_stalls[p] == 0)) begin
        $fatal(1, "tb: port %0d never filled its %0d beats with a client waiting", p, PortBeatRoom);
      end
      if (expect_aw_full != 0 && peak_bursts[p] != PortBurstRoom) begin
        $fatal(1, "tb: port %0d never held %0d bursts before AW", p, PortBurstRoom);
      end
      if (w_beats[p] < longint'(min_wraps) * irz_wr_engine_pkg::BeatBufDepth) begin
        $fatal(1, "tb: port %0d carried %0d w beats, fewer than %0d buffer turns", p, w_beats[p],
               min_wraps);
      end
    end
  endtask

  initial begin
    // start high so the first reset is an edge that the asynchronous flops see
    rst_n = 1'b1;
    kill_cmd = 1'b0;
    kill = 1'b0;
    cmd_start = 1'b0;
    cmd = '0;
    rec_enable = 1'b0;
    rec_next = 0;
    area_next = DataArea;
    for (int i = 0; i < NumClients; i++) begin
      beat[i] = '0;
    end
    rec = '0;
    #1;
    rst_n = 1'b0;
    if (selected) begin
      seed = 1;
      num_cmds = 20;
      bursts_per_client = 16;
      oob_pct = 0;
      unstrobed_pct = 0;
      err_pct = 0;
      kill_pct = 0;
      reset_pct = 0;
      rec_pct = 5;
      aw_stall_pct = 0;
      w_stall_pct = 0;
      valid_pct = 100;
      latency = 300;
      jitter = 100;
      fixed_len = -1;
      full_strb = 0;
      affinity = 0;
      min_rate = 0;
      w_after_aw = 0;
      stripe = 2048;
      w_hold = 0;
      aw_hold = 0;
      hold_period = 1000;
      expect_full = 0;
      expect_aw_full = 0;
      min_wraps = 0;
      kill_full = 0;
      walk = 0;
      active_clients = NumClients;
      gap_max = 0;
      touch = 0;
      split_gap_min = -1;
      kill_full_delay = 0;
      min_kill_full = 0;
      max_cycles = 3000000;
      void'($value$plusargs("seed=%d", seed));
      void'($value$plusargs("cmds=%d", num_cmds));
      void'($value$plusargs("bursts=%d", bursts_per_client));
      void'($value$plusargs("oob_pct=%d", oob_pct));
      void'($value$plusargs("unstrobed_pct=%d", unstrobed_pct));
      void'($value$plusargs("err_pct=%d", err_pct));
      void'($value$plusargs("kill_pct=%d", kill_pct));
      void'($value$plusargs("reset_pct=%d", reset_pct));
      void'($value$plusargs("rec_pct=%d", rec_pct));
      void'($value$plusargs("aw_stall=%d", aw_stall_pct));
      void'($value$plusargs("w_stall=%d", w_stall_pct));
      void'($value$plusargs("valid_pct=%d", valid_pct));
      void'($value$plusargs("lat=%d", latency));
      void'($value$plusargs("jitter=%d", jitter));
      void'($value$plusargs("len=%d", fixed_len));
      void'($value$plusargs("full_strb=%d", full_strb));
      void'($value$plusargs("affinity=%d", affinity));
      void'($value$plusargs("min_rate=%d", min_rate));
      void'($value$plusargs("w_after_aw=%d", w_after_aw));
      void'($value$plusargs("stripe=%d", stripe));
      void'($value$plusargs("w_hold=%d", w_hold));
      void'($value$plusargs("aw_hold=%d", aw_hold));
      void'($value$plusargs("hold_period=%d", hold_period));
      void'($value$plusargs("expect_full=%d", expect_full));
      void'($value$plusargs("expect_aw_full=%d", expect_aw_full));
      void'($value$plusargs("min_wraps=%d", min_wraps));
      void'($value$plusargs("kill_full=%d", kill_full));
      void'($value$plusargs("walk=%d", walk));
      void'($value$plusargs("clients=%d", active_clients));
      void'($value$plusargs("gap_max=%d", gap_max));
      void'($value$plusargs("touch=%d", touch));
      void'($value$plusargs("kill_full_delay=%d", kill_full_delay));
      void'($value$plusargs("min_kill_full=%d", min_kill_full));
      void'($value$plusargs("max_cycles=%d", max_cycles));
      void'($urandom(seed));
      for (int p = 0; p < NumPorts; p++) begin
        hold_offset[p] = urand(hold_period);
      end
      $display("tb: config %s, seed %0d, %0d commands", CfgName, seed, num_cmds);

      wait_cycles(3 + urand(3));
      rst_n <= 1'b1;
      wait_reset_stage();
      rec_enable = 1'b1;
      for (int i = 0; i < num_cmds; i++) begin
        run_command(i);
      end

      // let the records drain
      rec_enable = 1'b0;
      wait_cycles(2);
      while (!rec_idle || rec_valid || rec_order.size() != 0) begin
        @(posedge clk);
      end
      wait_cycles(4);
      compare_memory();
      check_rate();
      check_occupancy();
      if (touch != 0 && active_clients == 1 && stat_region_meets == 0) begin
        $fatal(1, "tb: no burst of one region followed one of the other in a granule");
      end
      if (stat_kill_full < min_kill_full) begin
        $fatal(1, "tb: %0d kills with a full port and a burst cut, fewer than %0d", stat_kill_full,
               min_kill_full);
      end
      if (oob_pct > 0 && kill_pct == 0 && reset_pct == 0 && stat_bounds == 0) begin
        $fatal(1, "tb: out-of-bounds bursts were sent but no bounds error was reported");
      end
      $display("tb: %0d bursts, %0d bounds errors, %0d write errors, %0d records (%0d with errors)",
               stat_bursts, stat_bounds, stat_werr, stat_records, stat_rec_err);
      $display(
          "tb: %0d data AWs, %0d of them merged from %0d client bursts, joins up to %0d cycles apart, continuing bursts left out from %0d cycles apart, %0d region meets",
          stat_data_aws, stat_merged_aws, stat_merged_aws + stat_joined, join_gap_max,
          split_gap_min, stat_region_meets);
      $display(
          "tb: %0d kills (%0d with writes open, %0d bursts cut, %0d with a port full), %0d resets, %0d cycles",
          stat_kills, stat_kill_busy, stat_kill_partial, stat_kill_full, stat_resets, cycle);
      $display("PASS");
      $finish;
    end
  end

endmodule
