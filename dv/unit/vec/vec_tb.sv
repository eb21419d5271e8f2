module vec_tb;

  import irz_pkg::*;

  localparam int unsigned QuotaPerPort = 48;
  localparam int unsigned KillBound = 10;
  localparam longint unsigned Watchdog = 2000000;
  // the first bursts of a stream meet the latency jitter, so the rate is also taken from this beat on
  localparam int unsigned SteadyFrom = 256;
  // a vector this long only runs until a kill, with memory that reads as zero
  localparam longint unsigned HugeLength = 64'd1 << 24;

  typedef struct {
    int unsigned     opcode;
    int unsigned     dtype;
    int unsigned     m;
    longint unsigned x;
    longint unsigned y;
    longint unsigned out;
    longint unsigned alpha;
    bit              invalid;
    bit              overflow;
    longint unsigned result;
    longint unsigned mem_addr[$];
    axi_data_t       mem_data[$];
    longint unsigned exp_addr[$];
    axi_data_t       exp_data[$];
  } vec_case_t;

  typedef struct {
    longint unsigned addr;
    int unsigned     len;
    longint unsigned due;
    bit              err;
  } burst_t;

  logic                clk = 1'b1;
  logic                rst_n = 1'b1;
  logic                cmd_start = 1'b0;
  irz_cmd_t            cmd = '0;
  logic                kill_cmd = 1'b0;
  logic                kill = 1'b0;
  logic                idle;
  logic                flag_invalid;
  logic                flag_overflow;
  logic         [ 1:0] rd_req_valid;
  logic         [ 1:0] rd_req_ready = '0;
  logic         [ 1:0] rd_req_take;
  irz_rd_req_t         rd_req            [2];
  logic         [ 1:0] rd_rsp_valid = '0;
  logic         [ 1:0] rd_rsp_ready;
  irz_rd_rsp_t         rd_rsp            [2];
  logic                wr_valid;
  logic                wr_ready = 1'b0;
  irz_wr_beat_t        wr_beat;
  logic         [63:0] result;

  always #1 clk = !clk;

  // reset falls between clock edges, so the asynchronous flops of every stage see its edge
  initial begin
    #1;
    rst_n = 1'b0;
  end

  // the unit and the engines see kill through their boundary registers, one cycle after the
  // command processor raises it
  always @(posedge clk) begin
    kill <= kill_cmd;
  end

  // like the read engine, no request is taken while kill is high
  assign rd_req_take = kill ? 2'b00 : rd_req_ready;

  irz_vec_unit #(
      .Cfg(IrzDefaultCfg)
  ) u_dut (
      .clk_i          (clk),
      .rst_ni         (rst_n),
      .cmd_start_i    (cmd_start),
      .cmd_i          (cmd),
      .kill_i         (kill_cmd),
      .idle_o         (idle),
      .flag_invalid_o (flag_invalid),
      .flag_overflow_o(flag_overflow),
      .rd_req_valid_o (rd_req_valid),
      .rd_req_ready_i (rd_req_take),
      .rd_req_o       (rd_req),
      .rd_rsp_valid_i (rd_rsp_valid),
      .rd_rsp_ready_o (rd_rsp_ready),
      .rd_rsp_i       (rd_rsp),
      .wr_valid_o     (wr_valid),
      .wr_ready_i     (wr_ready),
      .wr_o           (wr_beat),
      .result_o       (result)
  );

  // settings
  int unsigned     lat_min = 20;
  int unsigned     lat_max = 60;
  int unsigned     req_stall = 10;
  int unsigned     rsp_stall = 10;
  int unsigned     wr_stall = 10;
  int              kill_case = -1;
  int              reset_case = -1;
  int              err_case = -1;
  int unsigned     disturb_after = 100;
  int unsigned     kill_rate = 0;
  int unsigned     reset_rate = 0;
  int unsigned     last_duration = 3;
  int unsigned     err_burst = 0;
  real             min_rate = 0.0;
  real             max_dot32 = 0.0;
  real             max_dot64 = 0.0;

  longint unsigned cycle = 0;
  int              errors = 0;
  axi_data_t       mem                 [longint unsigned];
  bit              y_read              [longint unsigned];
  vec_case_t       cases               [$];

  // state of the running case
  bit              running = 1'b0;
  vec_case_t       cur;
  longint unsigned region_lo;
  longint unsigned region_hi;
  longint unsigned next_req            [2];
  int unsigned     bursts_seen         [2];
  int unsigned     inject_burst = 0;
  bit              inject = 1'b0;
  longint unsigned err_seen_at = 0;
  bit              err_seen = 1'b0;
  longint unsigned first_wr = 0;
  longint unsigned last_wr = 0;
  longint unsigned steady_wr = 0;
  longint unsigned first_rsp = 0;
  longint unsigned last_rsp = 0;
  int unsigned     wr_beats = 0;

  task automatic fail(input string text);
    errors++;
    $display("ERROR at cycle %0d: %s", cycle, text);
    if (errors > 20) begin
      $display("FAIL: too many errors");
      $finish;
    end
  endtask

  // case files
  task automatic load_cases(input string path);
    int fd;
    string word;
    vec_case_t c;
    longint unsigned addr;
    axi_data_t data;
    fd = $fopen(path, "r");
    if (fd == 0) $fatal(1, "cannot open %s", path);
    while ($fscanf(
        fd, "%s", word
    ) == 1) begin
      if (word == "case") begin
        c.mem_addr.delete();
        c.mem_data.delete();
        c.exp_addr.delete();
        c.exp_data.delete();
        void'($fscanf(
            fd,
            "%d %d %d %h %h %h %h %d %d %h",
            c.opcode,
            c.dtype,
            c.m,
            c.x,
            c.y,
            c.out,
            c.alpha,
            c.invalid,
            c.overflow,
            c.result
        ));
      end else if (word == "mem") begin
        void'($fscanf(fd, "%h %h", addr, data));
        c.mem_addr.push_back(addr);
        c.mem_data.push_back(data);
      end else if (word == "exp") begin
        void'($fscanf(fd, "%h %h", addr, data));
        c.exp_addr.push_back(addr);
        c.exp_data.push_back(data);
      end else if (word == "end") begin
        cases.push_back(c);
      end
    end
    $fclose(fd);
    $display("loaded %0d cases from %s", cases.size(), path);
  endtask

  function automatic int unsigned out_size(int unsigned dtype);
    return (dtype == 0) ? 8 : 4;
  endfunction

  function automatic int unsigned in_size(int unsigned dtype);
    case (dtype)
      0: return 8;
      1: return 4;
      2: return 2;
      default: return 1;
    endcase
  endfunction

  // read channels: in-order return per client with latency, stalls and a per-port quota
  burst_t      queue     [2] [$];
  int unsigned port_busy [2] [4];
  int unsigned beat_index[2];

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (!rst_n) begin
      for (int c = 0; c < 2; c++) begin
        queue[c].delete();
        beat_index[c] = 0;
        for (int p = 0; p < 4; p++) port_busy[c][p] = 0;
      end
      rd_req_ready <= '0;
      rd_rsp_valid <= '0;
    end else begin
      for (int c = 0; c < 2; c++) begin
        // request handshake
        if (rd_req_valid[c] && rd_req_take[c]) begin
          burst_t b;
          b.addr = rd_req[c].addr;
          b.len  = rd_req[c].len;
          b.due  = cycle + lat_min + $urandom_range(lat_max - lat_min);
          b.err  = inject && (c == 0) && (bursts_seen[0] == inject_burst);
          if (kill) fail("read request accepted during kill");
          if (b.addr[5:0] != 0) fail($sformatf("read %0d address %h not aligned", c, b.addr));
          if (b.addr[7:6] + b.len > 3)
            fail($sformatf("read %0d burst %h crosses a granule", c, b.addr));
          if (b.addr != next_req[c]) begin
            fail($sformatf("read %0d address %h, expected %h", c, b.addr, next_req[c]));
          end
          next_req[c] = b.addr + 64 * (b.len + 1);
          bursts_seen[c]++;
          port_busy[c][b.addr[9:8]]++;
          queue[c].push_back(b);
        end

        // response handshake
        if (rd_rsp_valid[c] && rd_rsp_ready[c]) begin
          if (rd_rsp[c].err && !kill) fail("a beat with an error was consumed");
          if (!kill) begin
            if (first_rsp == 0) first_rsp = cycle;
            last_rsp = cycle;
            if (c == 1) y_read[(queue[c][0].addr>>6)+beat_index[c]] = 1'b1;
          end
          if (beat_index[c] == queue[c][0].len) begin
            port_busy[c][queue[c][0].addr[9:8]]--;
            void'(queue[c].pop_front());
            beat_index[c] = 0;
          end else begin
            beat_index[c]++;
          end
        end

        // kill drops whatever the unit has not taken
        if (kill) begin
          while (queue[c].size() != 0) begin
            port_busy[c][queue[c][0].addr[9:8]]--;
            void'(queue[c].pop_front());
          end
          beat_index[c] = 0;
        end

        // next beat
        if (queue[c].size() != 0 && queue[c][0].due <= cycle && $urandom_range(
                99
            ) >= rsp_stall) begin
          longint unsigned addr;
          addr = queue[c][0].addr + 64 * beat_index[c];
          rd_rsp_valid[c] <= 1'b1;
          rd_rsp[c].data  <= mem.exists(addr >> 6) ? mem[addr>>6] : '0;
          rd_rsp[c].last  <= (beat_index[c] == queue[c][0].len);
          rd_rsp[c].err   <= queue[c][0].err;
          if (queue[c][0].err && !err_seen) begin
            err_seen = 1'b1;
            err_seen_at = cycle;
          end
        end else begin
          rd_rsp_valid[c] <= 1'b0;
        end
        rd_req_ready[c] <= !kill && ($urandom_range(
            99
        ) >= req_stall) && (port_busy[c][0] < QuotaPerPort) && (port_busy[c][1] < QuotaPerPort) &&
            (port_busy[c][2] < QuotaPerPort) && (port_busy[c][3] < QuotaPerPort);
      end
    end
  end

  // write channel: burst rules, region, read-before-write, memory update
  int unsigned     wr_left = 0;
  longint unsigned wr_next = 0;

  always @(posedge clk) begin
    if (!rst_n) begin
      wr_ready <= 1'b0;
      wr_left = 0;
    end else begin
      if (wr_valid && kill) fail("write valid during kill");
      // the write engine drops a burst that was cut by a kill
      if (kill) wr_left = 0;
      if (wr_valid && wr_ready) begin
        longint unsigned addr;
        if (wr_left == 0) begin
          addr = wr_beat.addr;
          if (addr[5:0] != 0) fail($sformatf("write address %h not aligned", addr));
          if (addr[7:6] + wr_beat.len > 3)
            fail($sformatf("write burst %h crosses a granule", addr));
          if (wr_beat.region != RegionOut0) fail("write region is not 0");
          wr_left = wr_beat.len + 1;
          wr_next = addr;
        end
        addr = wr_next;
        if (wr_beat.last != (wr_left == 1)) fail($sformatf("write last flag wrong at %h", addr));
        for (int b = 0; b < 64; b++) begin
          if (wr_beat.strb[b] && (addr + b < region_lo || addr + b >= region_hi)) begin
            fail($sformatf("write byte %h outside the region", addr + b));
          end
        end
        if (cur.opcode == 7 && !y_read.exists(addr >> 6)) begin
          fail($sformatf("y beat %h written before it was read", addr));
        end
        for (int b = 0; b < 64; b++) begin
          if (wr_beat.strb[b]) mem[addr>>6][8*b+:8] = wr_beat.data[8*b+:8];
        end
        if (first_wr == 0) first_wr = cycle;
        last_wr = cycle;
        wr_beats++;
        if (wr_beats == SteadyFrom) steady_wr = cycle;
        wr_next = addr + 64;
        wr_left--;
      end
      wr_ready <= ($urandom_range(99) >= wr_stall);
    end
  end

  // checks after a case
  task automatic check_case(input int index);
    bit written[longint unsigned];
    longint unsigned expect_result;
    for (int i = 0; i < cur.exp_addr.size(); i++) begin
      written[cur.exp_addr[i]>>6] = 1'b1;
      if (!mem.exists(cur.exp_addr[i] >> 6) || mem[cur.exp_addr[i]>>6] != cur.exp_data[i]) begin
        fail($sformatf(
             "case %0d: beat %h is %h, expected %h",
             index,
             cur.exp_addr[i],
             mem[cur.exp_addr[i]>>6],
             cur.exp_data[i]
             ));
      end
    end
    for (int i = 0; i < cur.mem_addr.size(); i++) begin
      if (!written.exists(cur.mem_addr[i] >> 6) && mem[cur.mem_addr[i]>>6] != cur.mem_data[i]) begin
        fail($sformatf("case %0d: beat %h changed", index, cur.mem_addr[i]));
      end
    end
    if (mem.size() != cur.mem_addr.size()) fail($sformatf("case %0d: stray beats written", index));
    expect_result = (cur.opcode == 6) ? cur.result : 0;
    if (result != expect_result) begin
      fail($sformatf("case %0d: result %h, expected %h", index, result, expect_result));
    end
    if (flag_invalid != cur.invalid || flag_overflow != cur.overflow) begin
      fail($sformatf(
           "case %0d: flags %b%b, expected %b%b",
           index,
           flag_invalid,
           flag_overflow,
           cur.invalid,
           cur.overflow
           ));
    end
  endtask

  task automatic setup_case(input int index);
    cur = cases[index];
    mem.delete();
    y_read.delete();
    for (int i = 0; i < cur.mem_addr.size(); i++) mem[cur.mem_addr[i]>>6] = cur.mem_data[i];
    if (cur.opcode == 6) begin
      region_lo = cur.out;
      region_hi = cur.out + 8;
    end else begin
      region_lo = cur.y;
      region_hi = cur.y + out_size(cur.dtype) * cur.m;
    end
    next_req[0] = cur.x;
    next_req[1] = cur.y;
    bursts_seen = '{0, 0};
    first_wr = 0;
    last_wr = 0;
    first_rsp = 0;
    last_rsp = 0;
    wr_beats = 0;
    err_seen = 1'b0;
  endtask

  task automatic start_case();
    irz_cmd_t c;
    c = '0;
    c.desc.opcode = cur.opcode[7:0];
    c.desc.dtype = cur.dtype[3:0];
    c.desc.m = cur.m;
    c.desc.b_rowptr = cur.x;
    c.desc.b_colidx = (cur.opcode == 6) ? cur.y : 64'h0bad_0000_0000_0040;
    c.desc.b_values = cur.alpha;
    c.desc.c_rowptr = (cur.opcode == 6) ? cur.out : cur.y;
    c.region[0].valid = 1'b1;
    c.region[0].base = region_lo;
    c.region[0].limit = region_hi - 1;
    cmd <= c;
    cmd_start <= 1'b1;
    @(posedge clk);
    cmd_start <= 1'b0;
    // the start reaches the unit through its boundary register
    @(posedge clk);
    @(posedge clk);
    if (idle) fail("idle in the cycle after start");
    @(posedge clk);
    if (idle) fail("idle two cycles after start");
  endtask

  // returns 1 when the case ran to completion
  task automatic run_case(input int index, input int disturb);
    longint unsigned started;
    setup_case(index);
    inject = (disturb == 3);
    inject_burst = err_burst;
    started = cycle;
    start_case();
    while (!idle) begin
      @(posedge clk);
      if (cycle - started > Watchdog) $fatal(1, "case %0d did not finish", index);
      if (disturb == 1 && cycle - started == disturb_after) begin
        kill_unit(index);
        return;
      end
      if (disturb == 2 && cycle - started == disturb_after) begin
        reset_unit(index);
        return;
      end
      if (disturb == 3 && err_seen && cycle >= err_seen_at + 3) begin
        kill_unit(index);
        return;
      end
    end
    if (disturb == 3) fail($sformatf("case %0d: the error burst was never returned", index));
    if (cur.m >= HugeLength)
      fail($sformatf("case %0d: a vector of %0d finished early", index, cur.m));
    check_case(index);
    $display("case %0d: op %0d type %0d m %0d done in %0d cycles", index, cur.opcode, cur.dtype,
             cur.m, cycle - started);
    report_rate(cycle - started);
    last_duration = int'(cycle - started);
  endtask

  task automatic kill_unit(input int index);
    longint unsigned since;
    $display("case %0d: kill at cycle %0d after %0d write beats", index, cycle, wr_beats);
    kill_cmd <= 1'b1;
    since = cycle;
    @(posedge clk);
    while (!idle) begin
      @(posedge clk);
      if (cycle - since > KillBound) begin
        fail("not idle within the kill bound");
        break;
      end
    end
    $display("case %0d: idle %0d cycles after kill", index, cycle - since);
    kill_cmd <= 1'b0;
    @(posedge clk);
  endtask

  task automatic reset_unit(input int index);
    $display("case %0d: reset at cycle %0d after %0d write beats", index, cycle, wr_beats);
    rst_n <= 1'b0;
    repeat (3) begin
      @(posedge clk);
      #0;
      if (rd_req_valid != '0 || rd_rsp_ready != '0 || wr_valid)
        fail("valid or ready high in reset");
    end
    rst_n <= 1'b1;
    // the command processor leaves reset with the unit, after the same reset stage
    repeat (UnitResetStages + 1) @(posedge clk);
  endtask

  task automatic report_rate(input longint unsigned cycles);
    real rate;
    real steady;
    if (cur.opcode == 7 && cur.m >= 4096) begin
      rate   = real'(wr_beats - 1) / real'(last_wr - first_wr);
      steady = real'(wr_beats - SteadyFrom) / real'(last_wr - steady_wr);
      $display(
          "PERF axpy_beats_per_cycle_type%0d=%0.3f (from write %0d, %0.3f from the first write)",
          cur.dtype, steady, SteadyFrom, rate);
      $display("%0d y beats in %0d cycles from start to idle", wr_beats, cycles);
      if (steady < min_rate) fail($sformatf("AXPY rate %0.3f below %0.3f", steady, min_rate));
    end
    if (cur.opcode == 6 && cur.m >= 1024) begin
      rate = real'(last_rsp - first_rsp) / real'(cur.m - 64 / in_size(cur.dtype));
      $display("PERF dot_cycles_per_element_type%0d=%0.3f (first to last beat, %0d cycles total)",
               cur.dtype, rate, cycles);
      if (cur.dtype == 0 && max_dot64 > 0.0 && rate > max_dot64) fail("DOT FP64 too slow");
      if (cur.dtype != 0 && cur.dtype != 3 && max_dot32 > 0.0 && rate > max_dot32) begin
        fail("DOT FP32 too slow");
      end
    end
  endtask

  initial begin
    string name;
    int rounds;
    int seed;
    if (!$value$plusargs("cases=%s", name)) $fatal(1, "no +cases given");
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("rounds=%d", rounds)) rounds = 1;
    void'($value$plusargs("lat_min=%d", lat_min));
    void'($value$plusargs("lat_max=%d", lat_max));
    void'($value$plusargs("req_stall=%d", req_stall));
    void'($value$plusargs("rsp_stall=%d", rsp_stall));
    void'($value$plusargs("wr_stall=%d", wr_stall));
    void'($value$plusargs("kill_case=%d", kill_case));
    void'($value$plusargs("reset_case=%d", reset_case));
    void'($value$plusargs("err_case=%d", err_case));
    void'($value$plusargs("disturb_after=%d", disturb_after));
    void'($value$plusargs("err_burst=%d", err_burst));
    void'($value$plusargs("kill_rate=%d", kill_rate));
    void'($value$plusargs("reset_rate=%d", reset_rate));
    void'($value$plusargs("min_rate=%f", min_rate));
    void'($value$plusargs("max_dot32=%f", max_dot32));
    void'($value$plusargs("max_dot64=%f", max_dot64));
    void'($urandom(seed));
    if (name == "huge") begin
      vec_case_t c;
      void'($value$plusargs("huge_op=%d", c.opcode));
      void'($value$plusargs("huge_type=%d", c.dtype));
      void'($value$plusargs("huge_m=%d", c.m));
      c.x = 64'h0000_0001_0000_0040;
      c.y = 64'h0000_8000_0000_0080;
      c.out = 64'h0000_0002_0000_0038;
      c.alpha = 64'h3ff0_0000_3f80_0001;
      cases.push_back(c);
    end else begin
      load_cases({"dv/tests/cases/vec/", name, ".txt"});
    end

    repeat (5) @(posedge clk);
    #0;
    if (rd_req_valid != '0 || rd_rsp_ready != '0 || wr_valid) fail("valid or ready high in reset");
    rst_n <= 1'b1;
    repeat (UnitResetStages + 1) @(posedge clk);

    for (int r = 0; r < rounds; r++) begin
      for (int i = 0; i < cases.size(); i++) begin
        int unsigned draw;
        draw = $urandom_range(99);
        if (i == kill_case) begin
          run_case(i, 1);
        end else if (i == reset_case) begin
          run_case(i, 2);
        end else if (i == err_case) begin
          run_case(i, 3);
        end else if (draw < kill_rate + reset_rate) begin
          // a clean run first gives the window in which the disturbance can land
          run_case(i, 0);
          disturb_after = $urandom_range(last_duration, 3);
          run_case(i, (draw < kill_rate) ? 1 : 2);
        end
        if (cases[i].m < HugeLength) run_case(i, 0);
      end
    end

    repeat (10) @(posedge clk);
    if (errors == 0) $display("PASS: %0d cases", cases.size() * rounds);
    else $display("FAIL: %0d errors", errors);
    $finish;
  end

endmodule
