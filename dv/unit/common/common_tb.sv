module common_tb;

  localparam int unsigned RrN = 5;
  localparam int unsigned RrIdxW = $clog2(RrN);
  localparam int unsigned WrrN = 16;
  localparam int unsigned WeightW = 4;
  localparam int unsigned WrrIdxW = $clog2(WrrN);
  localparam int unsigned NumStreams = 5;
  localparam int unsigned NumRams = 3;
  localparam int unsigned MeasureCycles = 200;
  localparam longint unsigned WatchdogCycles = 400000;

  logic clk;
  logic rst_n_async;
  logic rst_n;
  logic active;
  logic full_rate;
  int in_rate;
  int out_rate;
  int flush_rate;
  int cycles;
  longint unsigned cycle_count;
  int stream_errors[NumStreams];
  int stream_pops[NumStreams];
  int ram_errors[NumRams];
  int ram_reads[NumRams];
  int rr_errors;
  int wrr_errors;
  int rr_grants;
  int wrr_grants;

  // clock and watchdog
  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  always @(posedge clk) begin
    cycle_count <= cycle_count + 1;
    if (cycle_count > WatchdogCycles) begin
      $fatal(1, "watchdog: no end after %0d cycles", cycle_count);
    end
  end

  irz_rst_sync u_rst_sync (
      .clk_i (clk),
      .rst_ni(rst_n_async),
      .rst_no(rst_n)
  );

  // streams: flop fifos, ram fifo, skid
  common_fifo_check #(
      .Kind (0),
      .Depth(1)
  ) u_fifo1 (
      .clk_i       (clk),
      .rst_ni      (rst_n),
      .in_rate_i   (in_rate),
      .out_rate_i  (out_rate),
      .flush_rate_i(flush_rate),
      .active_i    (active),
      .full_rate_i (full_rate),
      .errors_o    (stream_errors[0]),
      .pops_o      (stream_pops[0])
  );

  common_fifo_check #(
      .Kind (0),
      .Depth(5)
  ) u_fifo5 (
      .clk_i       (clk),
      .rst_ni      (rst_n),
      .in_rate_i   (in_rate),
      .out_rate_i  (out_rate),
      .flush_rate_i(flush_rate),
      .active_i    (active),
      .full_rate_i (full_rate),
      .errors_o    (stream_errors[1]),
      .pops_o      (stream_pops[1])
  );

  common_fifo_check #(
      .Kind (1),
      .Depth(16)
  ) u_fifo_ram16 (
      .clk_i       (clk),
      .rst_ni      (rst_n),
      .in_rate_i   (in_rate),
      .out_rate_i  (out_rate),
      .flush_rate_i(flush_rate),
      .active_i    (active),
      .full_rate_i (full_rate),
      .errors_o    (stream_errors[2]),
      .pops_o      (stream_pops[2])
  );

  common_fifo_check #(
      .Kind (1),
      .Depth(6)
  ) u_fifo_ram6 (
      .clk_i       (clk),
      .rst_ni      (rst_n),
      .in_rate_i   (in_rate),
      .out_rate_i  (out_rate),
      .flush_rate_i(flush_rate),
      .active_i    (active),
      .full_rate_i (full_rate),
      .errors_o    (stream_errors[3]),
      .pops_o      (stream_pops[3])
  );

  common_fifo_check #(
      .Kind(2)
  ) u_skid (
      .clk_i       (clk),
      .rst_ni      (rst_n),
      .in_rate_i   (in_rate),
      .out_rate_i  (out_rate),
      .flush_rate_i(flush_rate),
      .active_i    (active),
      .full_rate_i (full_rate),
      .errors_o    (stream_errors[4]),
      .pops_o      (stream_pops[4])
  );

  // rams
  common_ram_check #(
      .Width(40),
      .Depth(24)
  ) u_ram_small (
      .clk_i   (clk),
      .active_i(active),
      .errors_o(ram_errors[0]),
      .reads_o (ram_reads[0])
  );

  common_ram_check #(
      .Width(64),
      .Depth(128)
  ) u_ram_mid (
      .clk_i   (clk),
      .active_i(active),
      .errors_o(ram_errors[1]),
      .reads_o (ram_reads[1])
  );

  common_ram_check #(
      .Width(7),
      .Depth(2)
  ) u_ram_tiny (
      .clk_i   (clk),
      .active_i(active),
      .errors_o(ram_errors[2]),
      .reads_o (ram_reads[2])
  );

  // round robin arbiter against the pointer rule
  logic [RrN-1:0] rr_req;
  logic [RrN-1:0] rr_grant;
  logic [RrIdxW-1:0] rr_grant_idx;
  logic rr_advance;
  int rr_last;
  int rr_wait[RrN];

  irz_rr_arb #(
      .N(RrN)
  ) u_rr (
      .clk_i      (clk),
      .rst_ni     (rst_n),
      .req_i      (rr_req),
      .grant_o    (rr_grant),
      .grant_idx_o(rr_grant_idx),
      .advance_i  (rr_advance)
  );

  function automatic int rr_expected(logic [RrN-1:0] req, int last);
    for (int step = 1; step <= RrN; step++) begin
      int candidate = (last + step) % RrN;
      if (req[candidate]) begin
        return candidate;
      end
    end
    return -1;
  endfunction

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rr_last <= RrN - 1;
      rr_req <= '0;
      rr_advance <= 1'b0;
      for (int i = 0; i < RrN; i++) begin
        rr_wait[i] <= 0;
      end
    end else begin
      automatic int expected = rr_expected(rr_req, rr_last);
      automatic logic [RrN-1:0] next_req = rr_req;
      if (expected < 0) begin
        if (rr_grant != '0) begin
          rr_errors <= rr_errors + 1;
          $display("rr: grant %b without requests", rr_grant);
        end
      end else if (rr_grant != RrN'(1) << expected || int'(rr_grant_idx) != expected) begin
        rr_errors <= rr_errors + 1;
        $display("rr: grant %b idx %0d, expected %0d", rr_grant, rr_grant_idx, expected);
      end
      if (rr_advance && expected >= 0) begin
        rr_grants <= rr_grants + 1;
        rr_last   <= expected;
        next_req[expected] = 1'b0;
        for (int i = 0; i < RrN; i++) begin
          if (i == expected) begin
            rr_wait[i] <= 0;
          end else if (rr_req[i]) begin
            if (rr_wait[i] + 1 > RrN - 1) begin
              rr_errors <= rr_errors + 1;
              $display("rr: requester %0d passed over %0d times", i, rr_wait[i] + 1);
            end
            rr_wait[i] <= rr_wait[i] + 1;
          end
        end
      end

      // requests hold until served
      for (int i = 0; i < RrN; i++) begin
        if (!next_req[i]) begin
          next_req[i] = active && ($urandom_range(99) < in_rate);
        end
      end
      rr_req <= next_req;
      rr_advance <= $urandom_range(99) < out_rate;
    end
  end

  // weighted round robin against the turn rule
  logic [WrrN-1:0] wrr_req;
  logic [WrrN-1:0][WeightW-1:0] wrr_weight;
  logic wrr_grant_valid;
  logic [WrrIdxW-1:0] wrr_grant_idx;
  logic wrr_advance;
  int wrr_last;
  int wrr_run;

  irz_wrr_arb #(
      .N      (WrrN),
      .WeightW(WeightW)
  ) u_wrr (
      .clk_i        (clk),
      .rst_ni       (rst_n),
      .req_i        (wrr_req),
      .weight_i     (wrr_weight),
      .grant_valid_o(wrr_grant_valid),
      .grant_idx_o  (wrr_grant_idx),
      .advance_i    (wrr_advance)
  );

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wrr_last <= WrrN - 1;
      wrr_run <= (1 << WeightW) - 1;
      wrr_req <= '0;
      wrr_advance <= 1'b0;
      for (int i = 0; i < WrrN; i++) begin
        wrr_weight[i] <= WeightW'($urandom);
      end
    end else begin
      automatic int   weight = (wrr_weight[wrr_last] == 0) ? 1 : int'(wrr_weight[wrr_last]);
      automatic int   expected = -1;
      automatic logic stay = wrr_req[wrr_last] && (wrr_run < weight);
      if (stay) begin
        expected = wrr_last;
      end else begin
        for (int step = 1; step <= WrrN; step++) begin
          if (expected < 0 && wrr_req[(wrr_last+step)%WrrN]) begin
            expected = (wrr_last + step) % WrrN;
          end
        end
      end
      if (wrr_grant_valid != (expected >= 0) ||
          (expected >= 0 && int'(wrr_grant_idx) != expected)) begin
        wrr_errors <= wrr_errors + 1;
        $display("wrr: grant %0b idx %0d, expected %0d (last %0d run %0d)", wrr_grant_valid,
                 wrr_grant_idx, expected, wrr_last, wrr_run);
      end
      if (wrr_advance && expected >= 0) begin
        wrr_grants <= wrr_grants + 1;
        if (stay) begin
          wrr_run <= wrr_run + 1;
        end else begin
          wrr_last <= expected;
          wrr_run  <= 1;
        end
      end

      // queues come and go; weights change now and then
      for (int i = 0; i < WrrN; i++) begin
        if ($urandom_range(99) < 10) begin
          wrr_req[i] <= active && ($urandom_range(99) < in_rate);
        end
      end
      if ($urandom_range(999) < 5) begin
        wrr_weight[$urandom_range(WrrN-1)] <= WeightW'($urandom);
      end
      wrr_advance <= $urandom_range(99) < out_rate;
    end
  end

  // sequence
  task automatic run_cycles(int count);
    repeat (count) @(posedge clk);
  endtask

  task automatic check_reset_release();
    int wait_cycles = 0;
    @(negedge clk);
    rst_n_async = 1'b1;
    while (rst_n !== 1'b1) begin
      @(negedge clk);
      wait_cycles++;
    end
    if (wait_cycles != 2) begin
      $fatal(1, "reset released after %0d cycles, expected 2", wait_cycles);
    end
  endtask

  int seed;
  int total_errors;
  int measured_pops[NumStreams];

  initial begin
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("in_rate=%d", in_rate)) in_rate = 60;
    if (!$value$plusargs("out_rate=%d", out_rate)) out_rate = 60;
    if (!$value$plusargs("flush_rate=%d", flush_rate)) flush_rate = 2;
    if (!$value$plusargs("cycles=%d", cycles)) cycles = 20000;
    void'($urandom(seed));
    cycle_count = 0;
    rr_errors = 0;
    wrr_errors = 0;
    rr_grants = 0;
    wrr_grants = 0;
    active = 1'b0;
    full_rate = 1'b0;
    // start high so the reset edge is seen whatever the random initial state
    rst_n_async = 1'b1;
    #1 rst_n_async = 1'b0;
    run_cycles(3 + $urandom_range(7));
    check_reset_release();

    // full rate, every stream but the one-entry fifo must move one item per cycle
    active = 1'b1;
    full_rate = 1'b1;
    run_cycles(50);
    for (int i = 0; i < NumStreams; i++) measured_pops[i] = stream_pops[i];
    run_cycles(MeasureCycles);
    for (int i = 1; i < NumStreams; i++) begin
      if (stream_pops[i] - measured_pops[i] != MeasureCycles) begin
        $fatal(1, "stream %0d moved %0d items in %0d full-rate cycles", i,
               stream_pops[i] - measured_pops[i], MeasureCycles);
      end
    end
    full_rate = 1'b0;

    // random traffic with a reset in the middle
    run_cycles(cycles / 2);
    @(negedge clk);
    rst_n_async = 1'b0;
    run_cycles(2 + $urandom_range(3));
    check_reset_release();
    run_cycles(cycles / 2);

    // drain
    active = 1'b0;
    run_cycles(100);

    total_errors = rr_errors + wrr_errors;
    for (int i = 0; i < NumStreams; i++) begin
      total_errors += stream_errors[i];
      if (stream_pops[i] == 0) $fatal(1, "stream %0d never moved", i);
    end
    for (int i = 0; i < NumRams; i++) begin
      total_errors += ram_errors[i];
      if (ram_reads[i] == 0) $fatal(1, "ram %0d never read", i);
    end
    if (rr_grants == 0 || wrr_grants == 0) $fatal(1, "an arbiter never granted");
    $display("pops %0d %0d %0d %0d %0d, rr grants %0d, wrr grants %0d", stream_pops[0],
             stream_pops[1], stream_pops[2], stream_pops[3], stream_pops[4], rr_grants, wrr_grants);
    if (total_errors != 0) $fatal(1, "%0d mismatches", total_errors);
    $display("PASS");
    $finish;
  end

endmodule
