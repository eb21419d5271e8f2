module spmm_src_env #(
    parameter irz_pkg::irz_cfg_t Cfg = irz_pkg::IrzTestCfg
) (
    input logic clk,
    input logic run
);

  import irz_pkg::*;

  localparam int unsigned TagDepth = 32;

  typedef struct {
    longint unsigned addr;
    int unsigned     first_pos;
    int unsigned     count;
    int unsigned     beats;
    longint unsigned due;
  } mem_req_t;

  typedef struct {
    longint unsigned first;
    longint unsigned count;
  } exp_segment_t;

  // dut
  logic rst_n;
  logic cmd_start;
  logic kill;
  logic idle;
  irz_cmd_t cmd;
  logic row_valid;
  logic row_ready;
  irz_spmv_row_t row;
  logic idx_req_valid;
  logic idx_req_ready;
  irz_spmv_idx_req_t idx_req;
  logic idx_valid;
  logic idx_ready;
  irz_spmv_idx_beat_t idx;
  logic aload_valid;
  logic aload_ready;
  irz_gemm_aload_t aload;
  logic feed_valid;
  logic feed_ready;
  irz_gemm_feed_t feed;
  logic breq_valid;
  logic breq_ready;
  irz_spmm_breq_t breq;

  irz_spmm_src #(
      .Cfg(Cfg)
  ) u_dut (
      .clk_i          (clk),
      .rst_ni         (rst_n),
      .cmd_start_i    (cmd_start),
      .cmd_i          (cmd),
      .kill_i         (kill),
      .idle_o         (idle),
      .row_valid_i    (row_valid),
      .row_ready_o    (row_ready),
      .row_i          (row),
      .idx_req_valid_o(idx_req_valid),
      .idx_req_ready_i(idx_req_ready),
      .idx_req_o      (idx_req),
      .idx_valid_i    (idx_valid),
      .idx_ready_o    (idx_ready),
      .idx_i          (idx),
      .aload_valid_o  (aload_valid),
      .aload_ready_i  (aload_ready),
      .aload_o        (aload),
      .feed_valid_o   (feed_valid),
      .feed_ready_i   (feed_ready),
      .feed_o         (feed),
      .breq_valid_o   (breq_valid),
      .breq_ready_i   (breq_ready),
      .breq_o         (breq)
  );

  // knobs
  int unsigned gap;
  int unsigned latency;
  int unsigned jitter;
  bit driving;
  int errors;
  longint unsigned cycle;

  // workload and reference streams
  irz_spmv_row_t rows_q[$];
  int unsigned colidx[longint unsigned];
  irz_gemm_aload_t exp_aload_q[$];
  irz_gemm_feed_t exp_feed_q[$];
  irz_spmm_breq_t exp_breq_q[$];
  exp_segment_t exp_seg_q[$];
  mem_req_t mem_q[$];
  irz_spmv_idx_beat_t beat_q[$];
  longint unsigned last_due;
  longint unsigned a_colidx;
  longint unsigned breq_count;
  longint unsigned first_breq;
  longint unsigned last_breq;
  longint unsigned member_count;
  longint unsigned first_member;
  longint unsigned last_member;
  longint unsigned seg_done;
  longint unsigned pass_count;

  function automatic bit chance(int unsigned percent);
    return ($urandom % 100) < percent;
  endfunction

  task automatic fail(string msg);
    errors++;
    if (errors < 20) $display("spmm_src_tb: ERROR at cycle %0d: %s", cycle, msg);
  endtask

  always @(posedge clk) cycle <= cycle + 1;

  // row records
  always @(posedge clk) begin
    if (!rst_n || kill || !driving) begin
      row_valid <= 1'b0;
    end else begin
      if (row_valid && row_ready) begin
        void'(rows_q.pop_front());
      end
      if (!row_valid || row_ready) begin
        if (rows_q.size() > 0 && !chance(gap)) begin
          row_valid <= 1'b1;
          row <= rows_q[0];
        end else begin
          row_valid <= 1'b0;
        end
      end
    end
  end

  // index requests, checked against the passes of each row, answered in order
  always @(posedge clk) begin
    if (!rst_n || kill) begin
      idx_req_ready <= 1'b0;
      idx_valid <= 1'b0;
      mem_q.delete();
      beat_q.delete();
    end else begin
      // beat delivery
      if (idx_valid && idx_ready) begin
        void'(beat_q.pop_front());
      end
      if (!idx_valid || idx_ready) begin
        if (beat_q.size() > 0 && !chance(gap)) begin
          idx_valid <= 1'b1;
          idx <= beat_q[0];
        end else begin
          idx_valid <= 1'b0;
        end
      end

      if (idx_req_valid && idx_req_ready) begin
        mem_req_t m;
        longint unsigned pos;
        int unsigned words;
        pos   = (idx_req.addr + 4 * idx_req.first_pos - a_colidx) / 4;
        words = 16 * (int'(idx_req.len) + 1);
        if (exp_seg_q.size() == 0) begin
          fail("index request without a pass");
        end else begin
          if (pos != exp_seg_q[0].first + seg_done) begin
            fail($sformatf(
                 "index request at position %0d, expected %0d", pos, exp_seg_q[0].first + seg_done
                 ));
          end
          if (idx_req.row_start != (seg_done == 0)) begin
            fail($sformatf("row_start %0d at position %0d", idx_req.row_start, pos));
          end
          if (idx_req.count == 0 || idx_req.first_pos + idx_req.count > words ||
              seg_done + idx_req.count > exp_seg_q[0].count) begin
            fail($sformatf(
                 "index request count %0d first_pos %0d len %0d",
                 idx_req.count,
                 idx_req.first_pos,
                 idx_req.len
                 ));
          end
          if (idx_req.addr % 64 != 0 || (idx_req.addr % 256) / 64 + idx_req.len > 3) begin
            fail($sformatf("index request address %h len %0d", idx_req.addr, idx_req.len));
          end
          seg_done += idx_req.count;
          if (seg_done >= exp_seg_q[0].count) begin
            void'(exp_seg_q.pop_front());
            seg_done = 0;
          end
        end
        m.addr = idx_req.addr;
        m.first_pos = idx_req.first_pos;
        m.count = idx_req.count;
        m.beats = int'(idx_req.len) + 1;
        m.due = cycle + latency + $urandom_range(0, jitter);
        if (m.due < last_due) m.due = last_due;
        last_due = m.due;
        mem_q.push_back(m);
      end
      idx_req_ready <= (mem_q.size() < TagDepth) && !chance(gap);

      // beats of the oldest request, once due
      if (mem_q.size() > 0 && mem_q[0].due <= cycle) begin
        mem_req_t m;
        int unsigned left;
        m = mem_q.pop_front();
        left = m.count;
        for (int unsigned b = 0; b < m.beats; b++) begin
          irz_spmv_idx_beat_t beat;
          int unsigned fp;
          int unsigned lp;
          fp = (b == 0) ? m.first_pos : 0;
          lp = (fp + left - 1 > 15) ? 15 : fp + left - 1;
          beat.ctx = '0;
          beat.first_pos = IdxPosW'(fp);
          beat.last_pos = IdxPosW'(lp);
          for (int unsigned i = 0; i < 16; i++) begin
            longint unsigned p;
            p = (m.addr + 64 * b + 4 * i - a_colidx) / 4;
            if (i >= fp && i <= lp) begin
              beat.index[i] = colidx[p];
            end else begin
              beat.index[i] = $urandom;
            end
          end
          left -= lp - fp + 1;
          beat_q.push_back(beat);
        end
      end
    end
  end


  // output streams
  always @(posedge clk) begin
    if (!rst_n) begin
      aload_ready <= 1'b0;
      feed_ready  <= 1'b0;
      breq_ready  <= 1'b0;
    end else begin
      // a kill reaches the unit a cycle late, and what it hands over in that cycle belongs to the
      // killed command
      if (!kill) begin
        if (aload_valid && aload_ready) begin
          if (exp_aload_q.size() == 0) begin
            fail("unexpected aload");
          end else if (aload != exp_aload_q[0]) begin
            fail($sformatf("aload %p, expected %p", aload, exp_aload_q[0]));
            void'(exp_aload_q.pop_front());
          end else begin
            void'(exp_aload_q.pop_front());
          end
        end
        if (feed_valid && feed_ready) begin
          irz_gemm_feed_t e;
          if (exp_feed_q.size() == 0) begin
            fail("unexpected feed record");
          end else begin
            e = exp_feed_q.pop_front();
            if (feed.kind != e.kind || feed.win != e.win ||
                (e.kind == FeedMember && (feed.pos != e.pos || feed.row != e.row ||
                                          feed.last != e.last))) begin
              fail($sformatf("feed %p, expected %p", feed, e));
            end
            if (e.kind == FeedMember) begin
              if (member_count == 0) first_member = cycle;
              last_member = cycle;
              member_count++;
            end
          end
        end
        if (breq_valid && breq_ready) begin
          if (exp_breq_q.size() == 0) begin
            fail("unexpected breq");
          end else begin
            if (breq != exp_breq_q[0]) begin
              fail($sformatf("breq %p, expected %p", breq, exp_breq_q[0]));
            end
            void'(exp_breq_q.pop_front());
          end
          if (breq_count == 0) first_breq = cycle;
          last_breq = cycle;
          breq_count++;
        end
      end
      aload_ready <= !chance(gap);
      feed_ready  <= !chance(gap);
      breq_ready  <= !chance(gap);
    end
  end

  // causes of gaps in the breq stream
  longint unsigned gap_no_beat;
  longint unsigned gap_no_pass;
  longint unsigned gap_other;

  always @(posedge clk) begin
    if (driving && breq_count > 0 && exp_breq_q.size() > 0 && !breq_valid) begin
      if (!u_dut.u_breq.slot_valid) gap_no_beat++;
      else if (!u_dut.u_breq.pass_valid) gap_no_pass++;
      else gap_other++;
    end
  end

  // idle must stay low while the command still has rows or output to deliver, from the cycle in
  // which the start has passed the boundary register
  logic start_seen_q;

  always @(posedge clk) start_seen_q <= cmd_start;

  always @(posedge clk) begin
    if (rst_n && !kill && driving && !cmd_start && !start_seen_q && idle &&
        (rows_q.size() > 0 || exp_aload_q.size() > 0 || exp_feed_q.size() > 0 ||
         exp_breq_q.size() > 0)) begin
      fail("idle with work left");
    end
  end

  // workload and reference from the pass rules
  task automatic build(int unsigned rows, longint unsigned first_base, int unsigned min_count,
                       int unsigned max_count, int unsigned empty_percent, longint unsigned nb,
                       longint unsigned kb, int unsigned k_rem, bit fp64);
    longint unsigned first;
    longint unsigned panel;
    bit half;
    panel = acc_half_blocks(Cfg, fp64);
    first = first_base;
    half = 1'b0;
    a_colidx = 64'h0000_0010_0000_0000 + 4 * $urandom_range(0, 1023);
    if (chance(30)) a_colidx = 64'hFFFF_FFF0_0000_0000 + 4 * $urandom_range(0, 1023);
    cmd = '0;
    cmd.desc.opcode = 8'(OpSpmm);
    cmd.desc.dtype = fp64 ? 4'(TypeFp64) : 4'(TypeFp32);
    cmd.desc.a_colidx = a_colidx;
    cmd.desc.k = 32'(4 * kb - ((k_rem == 0) ? 0 : 4 - k_rem));
    cmd.mb = BlkDimW'(rows);
    cmd.kb = BlkDimW'(kb);
    cmd.nb = BlkDimW'(nb);
    for (int unsigned r = 0; r < rows; r++) begin
      irz_spmv_row_t   rec;
      longint unsigned count;
      longint unsigned k;
      longint unsigned spread;
      longint unsigned passes;
      count = chance(empty_percent) ? 0 : $urandom_range(min_count, max_count);
      if (count > kb) count = kb;
      rec.row   = BlkDimW'(r);
      rec.first = BlkIdxW'(first);
      rec.count = BlkIdxW'(count);
      rows_q.push_back(rec);
      spread = (kb - count) / (count + 1);
      k = $urandom_range(0, spread);
      for (longint unsigned i = 0; i < count; i++) begin
        colidx[first+i] = 32'(k);
        k += 1 + $urandom_range(0, spread);
      end
      if (count > 0 && chance(30)) colidx[first+count-1] = 32'(kb - 1);
      passes = (nb + panel - 1) / panel;
      for (longint unsigned p = 0; p < passes; p++) begin
        irz_gemm_win_t   win;
        irz_gemm_aload_t a;
        irz_gemm_feed_t  f;
        longint unsigned col_base;
        longint unsigned col_count;
        col_base = p * panel;
        col_count = (nb - col_base < panel) ? nb - col_base : panel;
        win = '0;
        win.half = half;
        win.row0 = BlkDimW'(r);
        win.rows = 1;
        win.wlog = 0;
        win.col_base = BlkDimW'(col_base);
        win.first_panel = (p == 0);
        win.last_panel = (p == passes - 1);
        win.fifo = 1'b1;
        a.half = half;
        a.fifo = 1'b1;
        a.first = BlkIdxW'(first);
        a.count = BlkIdxW'(count);
        exp_aload_q.push_back(a);
        f = '0;
        f.kind = FeedWinStart;
        f.win = win;
        exp_feed_q.push_back(f);
        for (longint unsigned i = 0; i < count; i++) begin
          irz_spmm_breq_t b;
          f.kind = FeedMember;
          f.pos  = BlkIdxW'(first + i);
          f.row  = '0;
          f.last = 1'b1;
          exp_feed_q.push_back(f);
          b.k = BlkDimW'(colidx[first+i]);
          for (int unsigned e = 0; e < 4; e++) begin
            b.kmask[e] = (4 * longint'(colidx[first+i]) + e) < longint'(cmd.desc.k);
          end
          b.col_first = BlkDimW'(col_base);
          b.col_count = (AccAddrW + 1)'(col_count);
          exp_breq_q.push_back(b);
        end
        f = '0;
        f.kind = FeedWinEnd;
        f.win = win;
        exp_feed_q.push_back(f);
        if (count > 0) begin
          exp_segment_t s;
          s.first = first;
          s.count = count;
          exp_seg_q.push_back(s);
        end
        half = !half;
        pass_count++;
      end
      first += count;
    end
  endtask

  task automatic clear_workload();
    rows_q.delete();
    colidx.delete();
    exp_aload_q.delete();
    exp_feed_q.delete();
    exp_breq_q.delete();
    exp_seg_q.delete();
    seg_done = 0;
    last_due = 0;
    breq_count = 0;
    member_count = 0;
    pass_count = 0;
  endtask

  function automatic bit workload_done();
    return rows_q.size() == 0 && exp_aload_q.size() == 0 && exp_feed_q.size() == 0 &&
        exp_breq_q.size() == 0 && exp_seg_q.size() == 0;
  endfunction

  // after a reset the start goes out in the first cycle after the unit's reset stage releases
  task automatic pulse_start();
    if (rst_n) begin
      @(posedge clk);
    end else begin
      rst_n <= 1'b1;
      repeat (UnitResetStages) @(posedge clk);
    end
    cmd_start <= 1'b1;
    @(posedge clk);
    cmd_start <= 1'b0;
    driving   <= 1'b1;
  endtask

  task automatic run_to_end(longint unsigned limit, output bit ok);
    longint unsigned start;
    start = cycle;
    ok = 1'b0;
    while (cycle - start < limit) begin
      @(posedge clk);
      if (workload_done()) begin
        ok = 1'b1;
        break;
      end
    end
    repeat (4) @(posedge clk);
    driving = 1'b0;
    if (!ok) begin
      fail($sformatf(
           "no end: rows %0d aload %0d feed %0d breq %0d segments %0d",
           rows_q.size(),
           exp_aload_q.size(),
           exp_feed_q.size(),
           exp_breq_q.size(),
           exp_seg_q.size()
           ));
    end else if (!idle) begin
      fail("not idle after the last record");
    end
  endtask

  // one random command of the test
  task automatic random_command(bit fp64, int unsigned rows, int unsigned max_count,
                                longint unsigned nb_limit);
    longint unsigned nb;
    longint unsigned kb;
    longint unsigned first_base;
    int unsigned pick;
    pick = $urandom_range(0, 9);
    if (pick < 4) nb = $urandom_range(1, 2);
    else if (pick < 7) nb = $urandom_range(3, 40);
    else nb = $urandom_range(1, (nb_limit > 7000) ? 7000 : nb_limit);
    kb = chance(30) ? (64'h2000_0000 - $urandom_range(0, 3)) : $urandom_range(1, 400);
    first_base = chance(30) ? (64'h1_0000_0000 - $urandom_range(0, 2000)) : $urandom_range(0, 300);
    clear_workload();
    build(rows, first_base, 1, max_count, 20, nb, kb, $urandom_range(0, 3), fp64);
  endtask

  initial begin
    string test;
    int unsigned commands;
    int unsigned rows;
    int unsigned max_count;
    bit ok;
    bit fp64;
    // the reset falls before the first clock edge, so the asynchronous flops are cleared by it
    rst_n = 1'b1;
    cmd_start = 1'b0;
    kill = 1'b0;
    driving = 1'b0;
    errors = 0;
    cycle = 0;
    gap_no_beat = 0;
    gap_no_pass = 0;
    gap_other = 0;
    cmd = '0;
    row_valid = 1'b0;
    idx_valid = 1'b0;
    #1 rst_n = 1'b0;
    wait (run);
    if (!$value$plusargs("test=%s", test)) test = "random";
    if (!$value$plusargs("gap=%d", gap)) gap = 0;
    if (!$value$plusargs("latency=%d", latency)) latency = 20;
    if (!$value$plusargs("jitter=%d", jitter)) jitter = 20;
    if (!$value$plusargs("commands=%d", commands)) commands = 3;
    if (!$value$plusargs("rows=%d", rows)) rows = 40;
    if (!$value$plusargs("max_count=%d", max_count)) max_count = 40;
    fp64 = $test$plusargs("fp64");
    repeat (5) @(posedge clk);
    rst_n <= 1'b1;
    repeat (3) @(posedge clk);

    if (test == "rate") begin
      longint unsigned nb;
      int unsigned min_count;
      int unsigned need;
      real bound;
      real rate;
      if (!$value$plusargs("nb=%d", nb)) nb = 1;
      if (!$value$plusargs("min_count=%d", min_count)) min_count = 1;
      if (!$value$plusargs("need=%d", need)) need = 0;
      clear_workload();
      build(rows, 0, min_count, max_count, 0, nb, 64'h0100_0000, 0, fp64);
      pulse_start();
      run_to_end(4000000, ok);
      $display("spmm_src_tb: PERF %0d breqs in %0d cycles from the first, %0.3f per cycle",
               breq_count, last_breq - first_breq + 1,
               real'(breq_count) / real'(last_breq - first_breq + 1));
      // every pass also carries a window start and end on the feed link
      bound = real'(member_count) / real'(member_count + 2 * pass_count);
      rate  = real'(breq_count) / real'(last_breq - first_breq + 1);
      $display("spmm_src_tb: feed link bound %0.3f members per cycle", bound);
      if (need > 0 && rate * 100.0 < real'(need) * bound) begin
        fail($sformatf("breq rate %0.3f below %0d%% of the feed link bound", rate, need));
      end
      $display("spmm_src_tb: breq gaps: %0d without a beat, %0d without a pass, %0d other",
               gap_no_beat, gap_no_pass, gap_other);
      $display("spmm_src_tb: PERF %0d members in %0d cycles from the first, %0.3f per cycle",
               member_count, last_member - first_member + 1,
               real'(member_count) / real'(last_member - first_member + 1));
    end else if (test == "huge") begin
      // rows of the widest C, 2^18 passes each in FP32 at the default configuration
      clear_workload();
      build(rows, 64'h1_FFFF_FFF0, 1, max_count, 0, 64'h2000_0000, 64'h2000_0000, 1, fp64);
      pulse_start();
      run_to_end(8000000, ok);
      $display("spmm_src_tb: %0d passes, %0d breqs at cycle %0d", pass_count, breq_count, cycle);
    end else begin
      for (int unsigned c = 0; c < commands; c++) begin
        bit interrupt;
        interrupt = (test == "kill" || test == "reset") && (c % 2 == 0);
        random_command(fp64 || (test == "mixed" && chance(50)), rows, max_count,
                       (test == "passes") ? 40000 : 7000);
        pulse_start();
        if (interrupt) begin
          repeat ($urandom_range(50, 600)) @(posedge clk);
          $display("spmm_src_tb: %s at cycle %0d with %0d breqs left", test, cycle,
                   exp_breq_q.size());
          if (test == "kill") begin
            kill <= 1'b1;
            driving <= 1'b0;
            @(posedge clk);
            clear_workload();
            // sampled from the second edge on, after the boundary register and then the flops
            // have taken the kill
            repeat ($urandom_range(2, 5)) @(posedge clk);
            if (!idle) fail("busy one cycle after the kill");
            kill <= 1'b0;
          end else begin
            rst_n   <= 1'b0;
            driving <= 1'b0;
            @(posedge clk);
            clear_workload();
            repeat ($urandom_range(0, 3)) @(posedge clk);
            if (row_ready || idx_ready || aload_valid || feed_valid || breq_valid ||
                idx_req_valid) begin
              fail("transfer possible in reset");
            end
          end
          if (rst_n) begin
            @(posedge clk);
            if (aload_valid || feed_valid || breq_valid || idx_req_valid || !idle) begin
              fail("outputs active after the kill");
            end
          end
        end else begin
          run_to_end(2000000, ok);
          if (!ok) break;
          $display("spmm_src_tb: command %0d done at cycle %0d, %0d breqs", c, cycle, breq_count);
        end
      end
    end

    repeat (5) @(posedge clk);
    if (errors == 0) begin
      $display("spmm_src_tb: PASS");
    end else begin
      $display("spmm_src_tb: FAIL with %0d errors", errors);
    end
    $finish;
  end

endmodule
