module bcache_env #(
    parameter irz_pkg::irz_cfg_t Cfg = irz_pkg::IrzTestCfg
) (
    input logic clk,
    input logic run
);

  import irz_pkg::*;
  import bcache_tb_pkg::*;

  localparam int unsigned Lines = Cfg.BcacheLines;
  localparam int unsigned Ways = Cfg.BcacheWays;
  localparam int unsigned Sets = Lines / Ways;
  localparam int unsigned Quota = rd_quota(Cfg, int'(RdBcache0));
  localparam int unsigned KillIdleBound = 8;
  localparam int unsigned KeyW = irz_bcache_pkg::KeyW;

  typedef struct {
    axi_addr_t       addr;
    int unsigned     len;
    longint unsigned due;
    bit              err;
  } burst_t;

  typedef struct {
    logic [RawBlockW-1:0] b;
    logic [BlkDimW-1:0]   col;
    logic [3:0]           kmask;
    logic                 last;
  } expect_t;

  // dut ports
  logic                  rst_n;
  logic                  cmd_start;
  irz_cmd_t              cmd;
  logic                  kill;
  logic                  idle;
  logic                  kgrp_valid;
  logic                  kgrp_ready;
  irz_gemm_kgrp_t        kgrp;
  logic                  bcol_valid;
  logic                  bcol_ready;
  irz_gemm_bcol_t        bcol;
  logic            [3:0] req_valid;
  logic            [3:0] req_ready;
  irz_rd_req_t           req            [4];
  logic            [3:0] rsp_valid;
  logic            [3:0] rsp_ready;
  irz_rd_rsp_t           rsp            [4];
  logic                  bblk_valid;
  logic                  bblk_ready;
  irz_gemm_bblk_t        bblk;

  // knobs
  int unsigned           latency;
  int unsigned           jitter;
  int unsigned           req_stall;
  int unsigned           rsp_gap;
  int unsigned           in_rate;
  int unsigned           out_rate;
  longint unsigned       err_at;

  // state
  burst_t                pending        [4] [$];
  int unsigned           beat_pos       [4];
  longint unsigned       fills;
  longint unsigned       err_beats;
  irz_gemm_kgrp_t        kgrp_q         [$];
  irz_gemm_bcol_t        bcol_q         [$];
  expect_t               expect_q       [$];
  longint unsigned       delivered;
  longint unsigned       first_out;
  longint unsigned       rate_from;
  longint unsigned       last_out;
  int unsigned           errors;
  bit                    flushing;
  axi_addr_t             b_values;
  longint unsigned       set_full_waits;
  int unsigned           block_bytes;

  irz_bcache #(
      .Cfg(Cfg)
  ) u_dut (
      .clk_i              (clk),
      .rst_ni             (rst_n),
      .cmd_start_i        (cmd_start),
      .cmd_i              (cmd),
      .kill_i             (kill),
      .idle_o             (idle),
      .kgrp_valid_i       (kgrp_valid),
      .kgrp_ready_o       (kgrp_ready),
      .kgrp_i             (kgrp),
      .bcol_valid_i       (bcol_valid),
      .bcol_ready_o       (bcol_ready),
      .bcol_i             (bcol),
      .fill_rd_req_valid_o(req_valid),
      .fill_rd_req_ready_i(req_ready),
      .fill_rd_req_o      (req),
      .fill_rd_rsp_valid_i(rsp_valid),
      .fill_rd_rsp_ready_o(rsp_ready),
      .fill_rd_rsp_i      (rsp),
      .bblk_valid_o       (bblk_valid),
      .bblk_ready_i       (bblk_ready),
      .bblk_o             (bblk)
  );

  // memory behind the four channels, in order per channel
  always @(posedge clk) begin
    for (int c = 0; c < 4; c++) begin
      if (!rst_n || flushing) begin
        pending[c].delete();
        beat_pos[c] = 0;
        req_ready[c] <= 1'b0;
        rsp_valid[c] <= 1'b0;
      end else begin
        if (req_valid[c] && req_ready[c]) begin
          burst_t b;
          longint unsigned due;
          due = tb_cycle + latency + $urandom_range(jitter);
          if (pending[c].size() > 0 && pending[c][$].due > due) due = pending[c][$].due;
          b.addr = req[c].addr;
          b.len  = req[c].len;
          b.due  = due;
          fills++;
          b.err = (err_at != 0) && (fills == err_at);
          if (req[c].addr[9:8] != 2'(c)) begin
            $error("fill on channel %0d for address %h of another port", c, req[c].addr);
            errors++;
          end
          if (32'(req[c].addr[7:6]) + 32'(req[c].len) > 3) begin
            $error("fill crosses a granule: %h len %0d", req[c].addr, req[c].len);
            errors++;
          end
          pending[c].push_back(b);
        end
        if (rsp_valid[c] && rsp_ready[c]) begin
          if (rsp[c].last) begin
            void'(pending[c].pop_front());
            beat_pos[c] = 0;
          end else begin
            beat_pos[c]++;
          end
        end
        req_ready[c] <= (pending[c].size() < Quota) && ($urandom_range(99) >= req_stall);
        if (pending[c].size() > 0 && pending[c][0].due <= tb_cycle &&
            (rsp_valid[c] && !rsp_ready[c] || $urandom_range(
                99
            ) >= rsp_gap)) begin
          rsp_valid[c] <= 1'b1;
          rsp[c].data  <= beat_of(pending[c][0].addr + 64 * beat_pos[c]);
          rsp[c].last  <= (beat_pos[c] == pending[c][0].len);
          rsp[c].err   <= pending[c][0].err;
          if (pending[c][0].err) err_beats++;
        end else begin
          rsp_valid[c] <= 1'b0;
        end
      end
    end
  end

  // k-group and column drivers, independent of each other
  always @(posedge clk) begin
    if (!rst_n || flushing) begin
      kgrp_valid <= 1'b0;
      bcol_valid <= 1'b0;
    end else begin
      if (kgrp_valid && kgrp_ready) void'(kgrp_q.pop_front());
      if (bcol_valid && bcol_ready) void'(bcol_q.pop_front());
      if (!kgrp_valid || kgrp_ready) begin
        kgrp_valid <= (kgrp_q.size() > 0) && ($urandom_range(99) < in_rate);
        if (kgrp_q.size() > 0) kgrp <= kgrp_q[0];
      end
      if (!bcol_valid || bcol_ready) begin
        bcol_valid <= (bcol_q.size() > 0) && ($urandom_range(99) < in_rate);
        if (bcol_q.size() > 0) bcol <= bcol_q[0];
      end
    end
  end

  // nothing is offered or taken in reset, from the first edge that applies it
  int unsigned reset_edges;

  always @(posedge clk) begin
    if (rst_n) begin
      reset_edges = 0;
    end else begin
      if (reset_edges > 0 && run && (bblk_valid || req_valid != '0 || kgrp_ready || bcol_ready ||
                                     rsp_ready != '0)) begin
        $error("handshake signal high in reset");
        errors++;
      end
      reset_edges++;
    end
  end

  // checks that found every way of their set pinned, or their line at the pin count limit
  longint unsigned pin_limit_waits;

  always @(posedge clk) begin
    if (!rst_n) begin
      pin_limit_waits = 0;
    end else if (u_dut.u_tags.b_valid_q && u_dut.u_tags.b_hit &&
                 u_dut.u_tags.b_full[u_dut.u_tags.hit_way]) begin
      pin_limit_waits++;
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      set_full_waits = 0;
    end else if (u_dut.u_tags.b_valid_q && !u_dut.u_tags.b_hit && !u_dut.u_tags.victim_found) begin
      set_full_waits++;
    end
  end

  // delivery stall causes, for the rate report
  longint unsigned wait_group;
  longint unsigned wait_check;
  longint unsigned wait_line;
  longint unsigned wait_column;
  longint unsigned wait_output;

  always @(posedge clk) begin
    if (!rst_n || delivered < rate_from || expect_q.size() == 0) begin
      wait_group  = 0;
      wait_line   = 0;
      wait_column = 0;
      wait_output = 0;
    end else if (!u_dut.u_deliver.cur_valid_q) begin
      wait_group++;
    end else if (!u_dut.u_deliver.pin_valid_i) begin
      wait_check++;
    end else if (!u_dut.u_deliver.data_ready) begin
      wait_line++;
    end else if (!bcol_valid) begin
      wait_column++;
    end else if (!u_dut.u_deliver.credit) begin
      wait_output++;
    end
  end

  // output check
  always @(posedge clk) begin
    if (!rst_n || flushing) begin
      bblk_ready <= 1'b0;
    end else begin
      if (bblk_valid && bblk_ready) begin
        expect_t e;
        if (expect_q.size() == 0) begin
          $error("unexpected block col %0d", bblk.col);
          errors++;
        end else begin
          e = expect_q.pop_front();
          if (bblk.b !== e.b || bblk.col !== e.col || bblk.kmask !== e.kmask ||
              bblk.last !== e.last) begin
            if (errors < 10) begin
              $error("block %0d: col %0d/%0d kmask %h/%h last %0d/%0d data %s", delivered,
                     bblk.col, e.col, bblk.kmask, e.kmask, bblk.last, e.last,
                     (bblk.b === e.b) ? "ok" : "differs");
            end
            errors++;
          end
        end
        if (delivered == rate_from) first_out = tb_cycle;
        last_out = tb_cycle;
        delivered++;
      end
      bblk_ready <= ($urandom_range(99) < out_rate);
    end
  end

  task automatic wait_cycles(int unsigned n);
    repeat (n) @(posedge clk);
  endtask

  task automatic start_command(irz_opcode_e opcode, irz_dtype_e dtype, axi_addr_t base,
                               longint unsigned nnz);
    cmd = '0;
    cmd.desc.opcode = opcode;
    cmd.desc.dtype = dtype;
    cmd.desc.b_values = base;
    cmd.desc.b_nnz = nnz;
    b_values = base;
    block_bytes = 16 << elem_shift_in(dtype);
    @(posedge clk);
    cmd_start <= 1'b1;
    @(posedge clk);
    cmd_start <= 1'b0;
  endtask

  // queue one k-group with random columns and its expected blocks
  task automatic add_kgroup(kgroup_t g, bit symbolic);
    irz_gemm_kgrp_t r;
    logic [BlkDimW-1:0] col;
    r.k = g.k;
    r.kmask = g.kmask;
    r.b_first = BlkIdxW'(g.b_first);
    r.b_count = BlkIdxW'(g.b_count);
    kgrp_q.push_back(r);
    col = BlkDimW'($urandom_range(1000));
    for (longint unsigned i = 0; i < g.b_count; i++) begin
      irz_gemm_bcol_t c;
      expect_t e;
      col = col + BlkDimW'($urandom_range(3)) + 1'b1;
      c.col = col;
      c.last = (i == g.b_count - 1);
      bcol_q.push_back(c);
      e.b = symbolic ? '0 : block_of(b_values + (g.b_first + i) * block_bytes, block_bytes);
      e.col = col;
      e.kmask = g.kmask;
      e.last = c.last;
      expect_q.push_back(e);
    end
  endtask

  task automatic drain(longint unsigned bound);
    longint unsigned start;
    start = tb_cycle;
    while ((expect_q.size() != 0 || kgrp_q.size() != 0 || !idle) && tb_cycle - start < bound) begin
      @(posedge clk);
    end
    if (expect_q.size() != 0 || !idle) begin
      $error("no drain after %0d cycles: %0d blocks outstanding, idle %0d", bound, expect_q.size(),
             idle);
      errors++;
    end
  endtask

  // kill held until idle, with the surrounding units and the read engine flushed
  task automatic kill_command();
    longint unsigned start;
    @(posedge clk);
    kill <= 1'b1;
    flushing = 1'b1;
    kgrp_q.delete();
    bcol_q.delete();
    expect_q.delete();
    start = tb_cycle;
    @(posedge clk);
    while (!idle) begin
      @(posedge clk);
      if (tb_cycle - start > KillIdleBound) begin
        $error("not idle %0d cycles into kill", KillIdleBound);
        errors++;
        break;
      end
    end
    kill <= 1'b0;
    flushing = 1'b0;
    @(posedge clk);
  endtask

  // B made of rows, with k-groups of whole rows or slices in windows of ascending k
  task automatic random_traffic(irz_opcode_e opcode, irz_dtype_e dtype, axi_addr_t base,
                                int unsigned kgroups, int unsigned rows, int unsigned max_len);
    longint unsigned row_ptr[$];
    longint unsigned total;
    int unsigned n;
    bit symbolic;
    symbolic = (opcode == OpSymbolic);
    total = 0;
    for (int r = 0; r < int'(rows); r++) begin
      row_ptr.push_back(total);
      total += 1 + $urandom_range(max_len - 1);
    end
    row_ptr.push_back(total);
    start_command(opcode, dtype, base, total);
    n = 0;
    while (n < kgroups) begin
      int unsigned k;
      k = $urandom_range(rows / 4);
      while (k < rows && n < kgroups) begin
        kgroup_t g;
        longint unsigned len;
        len = row_ptr[k+1] - row_ptr[k];
        g.k = BlkDimW'(k);
        g.kmask = 4'($urandom_range(1, 15));
        g.b_first = row_ptr[k];
        g.b_count = len;
        if ($urandom_range(3) == 0 && len > 1) begin
          longint unsigned skip;
          skip = $urandom_range(int'(len - 1));
          g.b_first += skip;
          g.b_count = 1 + $urandom_range(int'(len - skip - 1));
        end
        add_kgroup(g, symbolic);
        if ($urandom_range(7) == 0) add_kgroup(g, symbolic);
        n++;
        k += 1 + $urandom_range(3);
      end
    end
  endtask

  function automatic irz_dtype_e dtype_from(string name);
    case (name)
      "fp64":  return TypeFp64;
      "bf16":  return TypeBf16;
      "int8":  return TypeInt8;
      default: return TypeFp32;
    endcase
  endfunction

  initial begin
    string mode;
    string dtype_name;
    irz_dtype_e dtype;
    int unsigned kgroups;
    int unsigned rows;
    int unsigned max_len;
    axi_addr_t base;
    rst_n = 1'b1;
    #1;
    rst_n = 1'b0;
    cmd_start = 1'b0;
    cmd = '0;
    kill = 1'b0;
    flushing = 1'b0;
    fills = 0;
    err_beats = 0;
    delivered = 0;
    errors = 0;
    err_at = 0;
    rate_from = 0;
    wait (run);
    if (!$value$plusargs("mode=%s", mode)) mode = "random";
    if (!$value$plusargs("dtype=%s", dtype_name)) dtype_name = "fp32";
    if (!$value$plusargs("latency=%d", latency)) latency = 300;
    if (!$value$plusargs("jitter=%d", jitter)) jitter = 100;
    if (!$value$plusargs("req_stall=%d", req_stall)) req_stall = 10;
    if (!$value$plusargs("rsp_gap=%d", rsp_gap)) rsp_gap = 10;
    if (!$value$plusargs("in_rate=%d", in_rate)) in_rate = 80;
    if (!$value$plusargs("out_rate=%d", out_rate)) out_rate = 70;
    if (!$value$plusargs("kgroups=%d", kgroups)) kgroups = 300;
    if (!$value$plusargs("rows=%d", rows)) rows = 200;
    if (!$value$plusargs("max_len=%d", max_len)) max_len = 24;
    dtype = dtype_from(dtype_name);
    base  = 64'h0000_0040_1000_0000 + 64 * $urandom_range(3);
    $display("bcache_env: lines %0d ways %0d lookahead %0d mode %s dtype %s", Lines, Ways,
             Cfg.Lookahead, mode, dtype_name);
    repeat (4) @(posedge clk);
    rst_n <= 1'b1;
    repeat (2) @(posedge clk);

    case (mode)
      "random": begin
        random_traffic(OpSpgemm, dtype, base, kgroups, rows, max_len);
        drain(2000000);
      end

      "symbolic": begin
        random_traffic(OpSymbolic, dtype, base, kgroups, rows, max_len);
        drain(2000000);
        if (fills != 0) begin
          $error("symbolic command issued %0d fills", fills);
          errors++;
        end
      end

      // nine rows each spanning every set, reused in turn
      "cyclic": begin
        kgroup_t seq[$];
        longint unsigned row_blocks;
        longint unsigned expect_next;
        longint unsigned expect_lru;
        int unsigned reps;
        if (!$value$plusargs("reps=%d", reps)) reps = 4;
        row_blocks = Sets * (256 / (16 << elem_shift_in(dtype)));
        start_command(OpSpgemm, dtype, 64'h0000_0040_2000_0000, 9 * row_blocks);
        for (int r = 0; r < int'(reps); r++) begin
          for (int k = 0; k < 9; k++) begin
            kgroup_t g;
            g.k = BlkDimW'(k);
            g.kmask = 4'hf;
            g.b_first = k * row_blocks;
            g.b_count = row_blocks;
            seq.push_back(g);
            add_kgroup(g, 1'b0);
          end
        end
        drain(4000000);
        expect_next =
            reference_fills(seq, block_bytes, 0, Sets, Ways, Cfg.Lookahead, 0, 1'b1, KeyW);
        expect_lru = reference_fills(seq, block_bytes, 0, Sets, Ways, Cfg.Lookahead, 0, 1'b0, KeyW);
        $display("cyclic: fills %0d, next-use reference %0d, lru reference %0d, %0d accesses",
                 fills, expect_next, expect_lru, 9 * reps * Sets);
        if (fills * 10 > expect_next * 11) begin
          $error("fills exceed the next-use reference by more than 10%%");
          errors++;
        end
        if (fills >= expect_lru) begin
          $error("fills not below lru");
          errors++;
        end
      end

      // next-use ties broken by recency: a refreshed line must outlive older lines that no
      // queued k-group names
      "lrutie": begin
        kgroup_t seq[$];
        longint unsigned bpl;
        longint unsigned expect_next;
        int unsigned reps;
        if (!$value$plusargs("reps=%d", reps)) reps = 4;
        bpl = 256 / (16 << elem_shift_in(dtype));
        start_command(OpSpgemm, dtype, 64'h0000_0040_5000_0000, (Ways + 1) * Sets * bpl);
        for (int r = 0; r < int'(reps); r++) begin
          int unsigned order[$];
          order.delete();
          for (int w = 0; w < int'(Ways); w++) order.push_back(w);
          order.push_back(0);
          order.push_back(Ways);
          order.push_back(0);
          // the refreshed line sits in way 0, and each phase drains before the next one, so at the
          // miss every way is unpinned, no queued k-group names one, and only recency decides
          foreach (order[i]) begin
            kgroup_t g;
            int unsigned line;
            line = order[i];
            g.k = BlkDimW'(1000 * r + line);
            g.kmask = 4'hf;
            g.b_first = (line * Sets + r % Sets) * bpl;
            g.b_count = bpl;
            seq.push_back(g);
            add_kgroup(g, 1'b0);
            if (i >= int'(Ways)) drain(400000);
          end
        end
        drain(400000);
        expect_next =
            reference_fills(seq, block_bytes, 0, Sets, Ways, Cfg.Lookahead, 0, 1'b1, KeyW);
        $display("lrutie: fills %0d, next-use reference with recency ties %0d", fills, expect_next);
        if (fills != expect_next) begin
          $error("fills differ from the next-use reference");
          errors++;
        end
      end

      // every k-group in one set, more lines than ways
      "oneset": begin
        int unsigned distinct;
        longint unsigned bpl;
        bpl = 256 / (16 << elem_shift_in(dtype));
        distinct = 3 * Ways;
        start_command(OpSpgemm, dtype, 64'h0000_0040_3000_0000, distinct * Sets * bpl);
        for (int n = 0; n < int'(kgroups); n++) begin
          kgroup_t g;
          int unsigned line;
          line = $urandom_range(distinct - 1);
          g.k = BlkDimW'(line);
          g.kmask = 4'($urandom_range(1, 15));
          g.b_first = line * Sets * bpl + $urandom_range(int'(bpl) - 1);
          g.b_count = 1 + $urandom_range(int'(line * Sets * bpl + bpl - g.b_first - 1));
          add_kgroup(g, 1'b0);
        end
        drain(4000000);
        $display("oneset: %0d cycles with every way of the set pinned", set_full_waits);
        if (set_full_waits == 0) begin
          $error("the set never filled with pins");
          errors++;
        end
      end

      // short k-groups in one line behind a slow output, up to the pin count limit
      "oneline": begin
        longint unsigned bpl;
        bpl = 256 / (16 << elem_shift_in(dtype));
        start_command(OpSpgemm, dtype, 64'h0000_0040_4000_0000, 4 * bpl);
        for (int n = 0; n < int'(kgroups); n++) begin
          kgroup_t g;
          g.k = BlkDimW'(n / 3);
          g.kmask = 4'($urandom_range(1, 15));
          g.b_first = bpl + $urandom_range(int'(bpl) - 1);
          g.b_count = 1 + $urandom_range(int'(2 * bpl - g.b_first - 1) % 2);
          add_kgroup(g, 1'b0);
        end
        drain(4000000);
        $display("oneline: %0d cycles with the line at the pin count limit", pin_limit_waits);
        if (pin_limit_waits == 0) begin
          $error("the pin count limit was never reached");
          errors++;
        end
      end

      // one k-group larger than the cache, then short ones
      "bigrow": begin
        kgroup_t g;
        longint unsigned bpl;
        bpl = 256 / (16 << elem_shift_in(dtype));
        start_command(OpSpgemm, dtype, base, 3 * Lines * bpl);
        g.k = 7;
        g.kmask = 4'h5;
        g.b_first = 3;
        g.b_count = 5 * Lines * bpl / 2;
        add_kgroup(g, 1'b0);
        g.k = 8;
        g.b_first = 1;
        g.b_count = 40;
        add_kgroup(g, 1'b0);
        g.b_first = 5 * Lines * bpl / 2 - 7;
        add_kgroup(g, 1'b0);
        drain(4000000);
      end

      // error beats on a fill, kill once they are seen, then a clean command
      "errkill": begin
        if (!$value$plusargs("err_at=%d", err_at)) err_at = 5;
        random_traffic(OpSpgemm, dtype, base, kgroups, rows, max_len);
        while (err_beats == 0) @(posedge clk);
        wait_cycles($urandom_range(200));
        kill_command();
        err_at = 0;
        fills  = 0;
        random_traffic(OpSpgemm, dtype, base + 64'h10_0000, kgroups, rows, max_len);
        drain(2000000);
      end

      // kill at a random point, then a new command
      "kill": begin
        int unsigned kills;
        if (!$value$plusargs("kills=%d", kills)) kills = 3;
        for (int i = 0; i < int'(kills); i++) begin
          random_traffic(OpSpgemm, dtype, base + 64'h10_0000 * i, kgroups, rows, max_len);
          wait_cycles($urandom_range(3000));
          kill_command();
        end
        random_traffic(OpSpgemm, dtype, base + 64'h100_0000, kgroups, rows, max_len);
        drain(2000000);
      end

      // reset in mid-traffic, then a command right after it
      "reset": begin
        random_traffic(OpSpgemm, dtype, base, kgroups, rows, max_len);
        wait_cycles(200 + $urandom_range(2000));
        rst_n <= 1'b0;
        kgrp_q.delete();
        bcol_q.delete();
        expect_q.delete();
        wait_cycles(5);
        rst_n <= 1'b1;
        wait_cycles(irz_pkg::UnitResetStages);
        random_traffic(OpSpgemm, dtype, base + 64'h20_0000, kgroups, rows, max_len);
        drain(2000000);
      end

      // hit-dominated stream with no backpressure
      "rate": begin
        real rate;
        in_rate   = 100;
        out_rate  = 100;
        rate_from = kgroups;
        random_traffic(OpSpgemm, dtype, base, kgroups * 8, rows, max_len);
        drain(2000000);
        rate = real'(delivered - rate_from) / real'(last_out - first_out);
        $display(
            "rate: %0d blocks in %0d cycles after the first %0d, %0.3f blocks per cycle, %0d fills",
            delivered - rate_from, last_out - first_out, rate_from, rate, fills);
        $display(
            "rate: stall cycles without a k-group %0d, check %0d, fill %0d, column %0d, room %0d",
            wait_group, wait_check, wait_line, wait_column, wait_output);
        if (rate < 0.9) begin
          $error("hit-dominated rate below 0.9 blocks per cycle");
          errors++;
        end
      end

      default: begin
        $error("unknown mode %s", mode);
        errors++;
      end
    endcase

    $display("bcache_env: %0d blocks delivered, %0d fills, %0d cycles, %0d errors", delivered,
             fills, tb_cycle, errors);
    if (errors == 0) begin
      $display("PASS");
    end else begin
      $display("FAIL");
    end
    $finish;
  end

endmodule
