module gemm_merge_tb;

  import irz_pkg::*;

  localparam int unsigned MaxRows = 32;
  localparam int unsigned Quota = 8;
  localparam longint unsigned DefaultWatchdog = 2000000;

  typedef struct {
    irz_gemm_feed_e kind;
    irz_gemm_win_t win;
    logic [BlkIdxW-1:0] pos;
    logic [BlkRowTagW-1:0] row;
    logic last;
  } feed_exp_t;

  typedef struct {
    logic [BlkIdxW-1:0] first;
    logic [BlkIdxW-1:0] count;
  } walk_exp_t;

  typedef struct {
    longint unsigned due;
    logic [AxiAddrW-1:0] addr;
    int unsigned beats;
  } burst_t;

  logic clk;
  logic rst_n;
  logic cmd_start;
  irz_cmd_t cmd;
  logic kill;
  logic idle;
  logic err_valid;
  irz_err_t err;
  logic plan_valid;
  logic plan_ready;
  irz_gemm_plan_t plan;
  logic req_valid;
  logic req_ready;
  logic req_open;
  irz_rd_req_t req;
  logic rsp_valid;
  logic rsp_ready;
  irz_rd_rsp_t rsp;
  logic aload_valid;
  logic aload_ready;
  irz_gemm_aload_t aload;
  logic feed_valid;
  logic feed_ready;
  irz_gemm_feed_t feed;
  logic kgrp_valid;
  logic kgrp_ready;
  irz_gemm_kgrp_t kgrp;
  logic bcol_valid;
  logic bcol_ready;
  irz_gemm_bcol_t bcol;

  // test settings
  string mode;
  int unsigned seed;
  int unsigned ready_pct;
  int unsigned plan_pct;
  int unsigned rsp_pct;
  int unsigned latency;
  int unsigned jitter;
  int unsigned cmds;
  int unsigned windows;
  bit symbolic;
  bit trace;
  int unsigned b_band;
  longint unsigned watchdog;
  longint unsigned cycle;

  // command image
  int unsigned kb;
  int unsigned nb;
  int unsigned brow_first[];
  int unsigned brow_count[];
  int unsigned colidx[$];
  logic [63:0] colidx_base;

  // stimulus and expected streams
  irz_gemm_plan_t plan_q[$];
  irz_gemm_aload_t aload_exp[$];
  feed_exp_t feed_exp[$];
  irz_gemm_kgrp_t kgrp_exp[$];
  logic [BlkDimW:0] bcol_exp[$];
  walk_exp_t walk_exp[$];
  int unsigned members_total;
  int unsigned groups_total;
  int unsigned split_groups;
  int unsigned dropped_groups;
  int unsigned panel_groups;
  longint unsigned beats_sent;
  longint unsigned err_beat;

  // error expectation
  bit err_expected;
  logic [63:0] err_addr_exp;
  longint unsigned bcol_limit;
  bit err_seen;
  longint unsigned bcol_seen;

  // memory model state
  burst_t mem_q[$];
  int unsigned port_busy[4];
  bit rsp_active;
  burst_t rsp_cur;
  int unsigned rsp_beat;
  bit stop_streams;

  // rate measurement
  longint unsigned first_plan_cycle;
  longint unsigned last_feed_cycle;
  longint unsigned member_count;
  longint unsigned last_bcol_cycle;
  longint unsigned merge_members;
  longint unsigned last_merge_cycle;
  longint unsigned kgrp_count;

  assign req_ready = req_open && (port_busy[req.addr[9:8]] < Quota);

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  irz_gemm_merge #(
      .Cfg(IrzDefaultCfg)
  ) u_dut (
      .clk_i               (clk),
      .rst_ni              (rst_n),
      .cmd_start_i         (cmd_start),
      .cmd_i               (cmd),
      .kill_i              (kill),
      .idle_o              (idle),
      .err_valid_o         (err_valid),
      .err_o               (err),
      .plan_valid_i        (plan_valid),
      .plan_ready_o        (plan_ready),
      .plan_i              (plan),
      .bwalk_rd_req_valid_o(req_valid),
      .bwalk_rd_req_ready_i(req_ready),
      .bwalk_rd_req_o      (req),
      .bwalk_rd_rsp_valid_i(rsp_valid),
      .bwalk_rd_rsp_ready_o(rsp_ready),
      .bwalk_rd_rsp_i      (rsp),
      .aload_valid_o       (aload_valid),
      .aload_ready_i       (aload_ready),
      .aload_o             (aload),
      .feed_valid_o        (feed_valid),
      .feed_ready_i        (feed_ready),
      .feed_o              (feed),
      .kgrp_valid_o        (kgrp_valid),
      .kgrp_ready_i        (kgrp_ready),
      .kgrp_o              (kgrp),
      .bcol_valid_o        (bcol_valid),
      .bcol_ready_i        (bcol_ready),
      .bcol_o              (bcol),
      .pass_valid_o        (),
      .pass_ready_i        (1'b1),
      .pass_base_o         ()
  );

  function automatic int unsigned urand(int unsigned limit);
    return (limit == 0) ? 0 : ($urandom % limit);
  endfunction

  function automatic bit chance(int unsigned pct);
    return urand(100) < pct;
  endfunction

  function automatic logic [3:0] kmask_of(int unsigned k);
    logic [3:0] mask;
    for (int kk = 0; kk < 4; kk++) begin
      mask[kk] = (longint'(4 * k + kk) < longint'(cmd.desc.k));
    end
    return mask;
  endfunction

  // B image: every row sorted and unique below nb
  task automatic build_b(int unsigned rows, int unsigned cols, int unsigned min_len,
                         int unsigned max_len, bit banded);
    kb = rows;
    nb = cols;
    brow_first = new[kb];
    brow_count = new[kb];
    colidx.delete();
    for (int unsigned r = 0; r < kb; r++) begin
      int unsigned len;
      int unsigned c;
      brow_first[r] = colidx.size();
      if (banded) begin
        int lo;
        int hi;
        lo = int'(r) - int'(b_band);
        hi = int'(r) + int'(b_band);
        if (lo < 0) lo = 0;
        if (hi > int'(nb) - 1) hi = int'(nb) - 1;
        for (int j = lo; j <= hi; j++) colidx.push_back(j);
      end else begin
        int unsigned cols_of_row[$];
        len = min_len + urand(max_len - min_len + 1);
        if (urand(6) == 0) len = 0;
        c = urand(nb);
        for (int unsigned i = 0; i < len; i++) begin
          cols_of_row.push_back((urand(4) == 0) ? urand(nb) : (c + urand(4 * len + 1)) % nb);
        end
        cols_of_row.sort();
        cols_of_row = cols_of_row.unique();
        foreach (cols_of_row[i]) colidx.push_back(cols_of_row[i]);
      end
      brow_count[r] = colidx.size() - brow_first[r];
    end
  endtask

  function automatic logic [31:0] mem_word(logic [63:0] byte_addr);
    longint signed p;
    p = longint'((byte_addr - colidx_base) >> 2);
    if ((byte_addr >= colidx_base) && (p < longint'(colidx.size()))) return colidx[p];
    return 32'hdead_0000 | 32'(byte_addr[15:0]);
  endfunction

  function automatic irz_gemm_win_t make_win(int unsigned half, int unsigned row0,
                                             int unsigned rows, int unsigned col_base,
                                             bit first_panel, bit last_panel, bit fifo);
    irz_gemm_win_t w;
    w = '0;
    w.half = half[0];
    w.row0 = BlkDimW'(row0);
    w.rows = WinRowsW'(rows);
    w.wlog = (rows <= 1) ? 0 : WinLogW'($clog2(rows));
    w.col_base = BlkDimW'(col_base);
    w.first_panel = first_panel;
    w.last_panel = last_panel;
    w.fifo = fifo;
    return w;
  endfunction

  // expected k-group with its walk
  task automatic expect_group(int unsigned k, int unsigned rows[$], int unsigned pos[$],
                              int unsigned b_first, int unsigned b_count);
    irz_gemm_kgrp_t g;
    feed_exp_t f;
    g.k = BlkDimW'(k);
    g.kmask = kmask_of(k);
    g.b_first = BlkIdxW'(b_first);
    g.b_count = BlkIdxW'(b_count);
    kgrp_exp.push_back(g);
    walk_exp.push_back('{first: BlkIdxW'(b_first), count: BlkIdxW'(b_count)});
    for (int i = 0; i < rows.size(); i++) begin
      f.kind = FeedMember;
      f.win  = '0;
      f.pos  = BlkIdxW'(pos[i]);
      f.row  = BlkRowTagW'(rows[i]);
      f.last = (i == rows.size() - 1);
      feed_exp.push_back(f);
      members_total++;
    end
    for (int unsigned i = 0; i < b_count; i++) begin
      bcol_exp.push_back({(i == b_count - 1), BlkDimW'(colidx[b_first+i])});
    end
    groups_total++;
  endtask

  // one window or pass: plan records and expected streams
  task automatic add_window(irz_gemm_win_t w, int unsigned a_first, int unsigned a_count,
                            int unsigned e_row[$], int unsigned e_pos[$], int unsigned e_k[$]);
    irz_gemm_plan_t p;
    feed_exp_t f;
    bit panel;
    int unsigned width;
    panel = !(w.first_panel && w.last_panel);
    width = ((cmd.desc.dtype == TypeFp64) ? 1024 : 2048) >> w.wlog;

    p = '0;
    p.kind = PlanWinStart;
    p.win = w;
    p.a_first = BlkIdxW'(a_first);
    p.a_count = BlkIdxW'(a_count);
    plan_q.push_back(p);
    for (int i = 0; i < e_k.size(); i++) begin
      p = '0;
      p.kind = PlanEntry;
      p.row = BlkRowTagW'(e_row[i]);
      p.pos = BlkIdxW'(e_pos[i]);
      p.k = BlkDimW'(e_k[i]);
      p.b_first = BlkIdxW'(brow_first[e_k[i]]);
      p.b_count = BlkIdxW'(brow_count[e_k[i]]);
      plan_q.push_back(p);
    end
    p = '0;
    p.kind = PlanWinEnd;
    plan_q.push_back(p);

    if (!symbolic) begin
      aload_exp.push_back('{half: w.half, fifo: w.fifo, first: BlkIdxW'(a_first),
                          count: BlkIdxW'(a_count)});
    end
    f.kind = FeedWinStart;
    f.win  = w;
    f.pos  = '0;
    f.row  = '0;
    f.last = 1'b0;
    feed_exp.push_back(f);

    if (w.fifo) begin
      for (int i = 0; i < e_k.size(); i++) begin
        int unsigned first;
        int unsigned count;
        int unsigned rows[$];
        int unsigned pos[$];
        first = brow_first[e_k[i]];
        count = brow_count[e_k[i]];
        if (panel) begin
          int unsigned lo;
          int unsigned n;
          lo = first;
          n  = 0;
          for (int unsigned q = first; q < first + count; q++) begin
            if (colidx[q] < w.col_base) lo = q + 1;
            else if (colidx[q] < w.col_base + width) n++;
          end
          first = lo;
          count = n;
        end
        if (panel && (count == 0)) dropped_groups++;
        if (panel && (count != 0)) panel_groups++;
        if (count != 0) begin
          rows = '{e_row[i]};
          pos  = '{e_pos[i]};
          expect_group(e_k[i], rows, pos, first, count);
        end
      end
    end else begin
      int unsigned ks[$];
      ks = e_k;
      ks.sort();
      ks = ks.unique();
      foreach (ks[g]) begin
        int unsigned rows[$];
        int unsigned pos [$];
        for (int i = 0; i < e_k.size(); i++) begin
          if (e_k[i] == ks[g]) begin
            rows.push_back(e_row[i]);
            pos.push_back(e_pos[i]);
          end
        end
        if (rows.size() > 16) split_groups++;
        while (rows.size() > 0) begin
          int unsigned part_rows[$];
          int unsigned part_pos [$];
          while ((rows.size() > 0) && (part_rows.size() < 16)) begin
            part_rows.push_back(rows.pop_front());
            part_pos.push_back(pos.pop_front());
          end
          expect_group(ks[g], part_rows, part_pos, brow_first[ks[g]], brow_count[ks[g]]);
        end
      end
    end

    f.kind = FeedWinEnd;
    f.win  = '0;
    feed_exp.push_back(f);
  endtask

  // one command: windows of random shape
  task automatic build_command(int unsigned index);
    int unsigned half;
    int unsigned row0;
    int unsigned apos;
    half = 0;
    row0 = 0;
    apos = urand(1000);
    plan_q.delete();
    aload_exp.delete();
    feed_exp.delete();
    kgrp_exp.delete();
    bcol_exp.delete();
    walk_exp.delete();
    members_total = 0;
    groups_total = 0;

    cmd = '0;
    cmd.desc.opcode = symbolic ? OpSymbolic : OpSpgemm;
    cmd.desc.dtype = TypeFp32;
    colidx_base = 64'h0000_0040_1000_0000 + 64'(4 * urand(16)) + 64'(index) * 64'h100_0000;

    if (mode == "perf") begin
      build_b(1024, 1024, 0, 0, 1'b1);
    end else if (mode == "panel") begin
      build_b(300, 7000, 1, 60, 1'b0);
    end else if (mode == "split") begin
      build_b(64, 200, 1, 12, 1'b0);
    end else begin
      build_b(400, 600, 1, 40, 1'b0);
    end
    cmd.nb = BlkDimW'(nb);
    cmd.kb = BlkDimW'(kb);
    cmd.desc.k = 32'(4 * kb - urand(4));
    cmd.desc.n = 32'(4 * nb);
    cmd.desc.b_colidx = colidx_base;
    cmd.desc.b_nnz = 64'(colidx.size());

    for (int unsigned wi = 0; wi < windows; wi++) begin
      int unsigned e_row[$];
      int unsigned e_pos[$];
      int unsigned e_k[$];
      int unsigned rows;
      int unsigned a_first;
      int unsigned kind;
      a_first = apos;
      kind = urand(10);
      if (mode == "perf") begin
        rows = 32;
        for (int unsigned r = 0; r < rows; r++) begin
          int lo;
          int hi;
          lo = int'(row0 + r) - 4;
          hi = int'(row0 + r) + 4;
          if (lo < 0) lo = 0;
          if (hi > int'(kb) - 1) hi = int'(kb) - 1;
          for (int k = lo; k <= hi; k++) begin
            e_row.push_back(r);
            e_pos.push_back(apos);
            e_k.push_back(k);
            apos++;
          end
        end
        add_window(make_win(half, row0, rows, 0, 1, 1, 0), a_first, apos - a_first, e_row, e_pos,
                   e_k);
        half ^= 1;
        row0 += rows;
        if (row0 + rows > kb) row0 = 0;
      end else if ((mode == "panel") && (kind < 5)) begin
        int unsigned passes;
        int unsigned ks[$];
        int unsigned n;
        n = 5 + urand(40);
        for (int unsigned i = 0; i < n; i++) ks.push_back(urand(kb));
        ks.sort();
        ks = ks.unique();
        passes = 2 + urand(3);
        for (int unsigned ps = 0; ps < passes; ps++) begin
          e_row.delete();
          e_pos.delete();
          e_k.delete();
          apos = a_first;
          foreach (ks[i]) begin
            if (brow_count[ks[i]] != 0) begin
              e_row.push_back(0);
              e_pos.push_back(apos);
              e_k.push_back(ks[i]);
            end
            apos++;
          end
          add_window(make_win(half, row0, 1, ps * 2048, ps == 0, ps == passes - 1, 1), a_first,
                     apos - a_first, e_row, e_pos, e_k);
          half ^= 1;
        end
        row0++;
      end else if ((kind < 2) || (mode == "fifo_long")) begin
        int unsigned ks[$];
        int unsigned n;
        n = (mode == "fifo_long") ? 1500 + urand(1500) : urand(60);
        for (int unsigned i = 0; i < n; i++) ks.push_back(urand(kb));
        ks.sort();
        ks = ks.unique();
        foreach (ks[i]) begin
          if (brow_count[ks[i]] != 0) begin
            e_row.push_back(0);
            e_pos.push_back(apos);
            e_k.push_back(ks[i]);
          end
          apos++;
        end
        add_window(make_win(half, row0, 1, 0, 1, 1, 1), a_first, apos - a_first, e_row, e_pos, e_k);
        half ^= 1;
        row0++;
      end else begin
        int unsigned budget;
        int unsigned span;
        int unsigned kbase;
        rows   = (mode == "split") ? 17 + urand(MaxRows - 16) : 2 + urand(MaxRows - 1);
        budget = 1024;
        span   = (mode == "split") ? 6 : (kind < 4 ? 3 + urand(20) : kb);
        kbase  = urand(kb - span + 1);
        for (int unsigned r = 0; r < rows; r++) begin
          int unsigned ks[$];
          int unsigned n;
          n = (mode == "split") ? 3 * span : urand(span < 40 ? span : 40);
          if (urand(8) == 0) n = 0;
          for (int unsigned i = 0; i < n; i++) ks.push_back(kbase + urand(span));
          ks.sort();
          ks = ks.unique();
          foreach (ks[i]) begin
            if (brow_count[ks[i]] != 0) begin
              if (budget == 0) break;
              budget--;
              e_row.push_back(r);
              e_pos.push_back(apos);
              e_k.push_back(ks[i]);
            end
            apos++;
          end
        end
        add_window(make_win(half, row0, rows, 8 * urand(100), 1, 1, 0), a_first, apos - a_first,
                   e_row, e_pos, e_k);
        half ^= 1;
        row0 += rows;
      end
    end
  endtask

  // corrupt one index of a walked row and find the first fault in walk order
  task automatic inject_error(bit order_fault);
    int unsigned target;
    int unsigned q;
    int unsigned pick;
    longint unsigned seen;
    if (walk_exp.size() == 0) return;
    pick = walk_exp.size() / 2 + urand(walk_exp.size() / 2);
    target = walk_exp[pick].first;
    q = target + urand(walk_exp[pick].count);
    if (order_fault && (q > target)) begin
      colidx[q] = colidx[q-1];
    end else begin
      colidx[q] = nb + urand(1000);
    end
    seen = 0;
    err_expected = 1'b0;
    foreach (walk_exp[i]) begin
      for (int unsigned p = walk_exp[i].first; p < walk_exp[i].first + walk_exp[i].count; p++) begin
        if ((colidx[p] >= nb) || ((p > walk_exp[i].first) && (colidx[p] <= colidx[p-1]))) begin
          err_expected = 1'b1;
          err_addr_exp = colidx_base + 64'(4 * p);
          bcol_limit   = seen;
          break;
        end
        seen++;
      end
      if (err_expected) break;
    end
    // expected columns follow the corrupted image
    seen = 0;
    foreach (walk_exp[i]) begin
      for (int unsigned p = walk_exp[i].first; p < walk_exp[i].first + walk_exp[i].count; p++) begin
        if (seen < bcol_exp.size()) bcol_exp[seen][BlkDimW-1:0] = BlkDimW'(colidx[p]);
        seen++;
      end
    end
  endtask

  // plan driver
  always @(posedge clk) begin
    if (!rst_n || kill || stop_streams) begin
      plan_valid <= 1'b0;
    end else begin
      if (plan_valid && plan_ready) begin
        if (trace)
          $display("[%0d] plan %s row %0d k %0d", cycle, plan.kind.name(), plan.row, plan.k);
        if (first_plan_cycle == 0) first_plan_cycle = cycle;
        void'(plan_q.pop_front());
      end
      if (plan_valid && !plan_ready) begin
        plan_valid <= 1'b1;
      end else if ((plan_q.size() > 0) && chance(plan_pct)) begin
        plan_valid <= 1'b1;
        plan <= plan_q[0];
      end else begin
        plan_valid <= 1'b0;
      end
    end
  end

  // read channel: in-order returns, eight bursts per port
  always @(posedge clk) begin
    if (!rst_n || kill) begin
      req_open  <= 1'b0;
      rsp_valid <= 1'b0;
      mem_q.delete();
      rsp_active = 1'b0;
      foreach (port_busy[i]) port_busy[i] = 0;
    end else begin
      if (req_valid && req_ready) begin
        burst_t b;
        if (req.addr[5:0] != 0) $fatal(1, "walk request not beat aligned: %h", req.addr);
        if ((int'(req.addr[7:6]) + int'(req.len)) > 3) $fatal(1, "walk burst leaves its granule");
        if (((req.addr + 64'(64 * (req.len + 1))) <= colidx_base) ||
            (req.addr >= colidx_base + 64'(4 * colidx.size()))) begin
          $fatal(1, "walk read outside B colidx: %h", req.addr);
        end
        b.due   = cycle + latency + urand(jitter + 1);
        b.addr  = req.addr;
        b.beats = req.len + 1;
        mem_q.push_back(b);
        port_busy[req.addr[9:8]]++;
      end
      if (rsp_valid && rsp_ready) begin
        rsp_beat++;
        if (rsp_beat == rsp_cur.beats) begin
          port_busy[rsp_cur.addr[9:8]]--;
          rsp_active = 1'b0;
        end
      end
      if (!rsp_active && (mem_q.size() > 0) && (mem_q[0].due <= cycle)) begin
        rsp_cur = mem_q.pop_front();
        rsp_active = 1'b1;
        rsp_beat = 0;
      end
      if (rsp_valid && !rsp_ready) begin
        rsp_valid <= 1'b1;
      end else if (rsp_active && chance(rsp_pct)) begin
        irz_rd_rsp_t r;
        logic [63:0] beat_addr;
        beat_addr = rsp_cur.addr + 64'(64 * rsp_beat);
        for (int l = 0; l < 16; l++) begin
          r.data[32*l+:32] = mem_word(beat_addr + 64'(4 * l));
        end
        r.last = (rsp_beat == rsp_cur.beats - 1);
        r.err  = (beats_sent == err_beat);
        beats_sent++;
        rsp <= r;
        rsp_valid <= 1'b1;
      end else begin
        rsp_valid <= 1'b0;
      end
      req_open <= chance(90);
    end
  end

  // output checks
  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > watchdog) $fatal(1, "watchdog at cycle %0d", cycle);
    aload_ready <= chance(ready_pct);
    feed_ready  <= chance(ready_pct);
    kgrp_ready  <= chance(ready_pct);
    bcol_ready  <= chance(ready_pct);
    if (rst_n && !kill) begin
      if (aload_valid && aload_ready) begin
        if (aload_exp.size() == 0) $fatal(1, "unexpected aload");
        if (aload != aload_exp[0]) begin
          $fatal(1, "aload mismatch: got %p want %p", aload, aload_exp[0]);
        end
        void'(aload_exp.pop_front());
      end
      if (u_dut.grp_valid && u_dut.grp_ready && (u_dut.grp.kind == PlanEntry)) begin
        merge_members++;
        last_merge_cycle = cycle;
      end
      if (feed_valid && feed_ready) begin
        if (feed_exp.size() == 0) $fatal(1, "unexpected feed");
        if ((feed.kind != feed_exp[0].kind) ||
            ((feed.kind == FeedWinStart) && (feed.win != feed_exp[0].win)) ||
            ((feed.kind == FeedMember) && ((feed.pos != feed_exp[0].pos) ||
             (feed.row != feed_exp[0].row) || (feed.last != feed_exp[0].last)))) begin
          $fatal(1, "feed mismatch at cycle %0d: got %p want %p", cycle, feed, feed_exp[0]);
        end
        if (feed.kind == FeedMember) member_count++;
        last_feed_cycle = cycle;
        void'(feed_exp.pop_front());
      end
      if (kgrp_valid && kgrp_ready) begin
        if (kgrp_exp.size() == 0) $fatal(1, "unexpected kgrp");
        if (kgrp != kgrp_exp[0]) $fatal(1, "kgrp mismatch: got %p want %p", kgrp, kgrp_exp[0]);
        kgrp_count++;
        void'(kgrp_exp.pop_front());
      end
      if (bcol_valid && bcol_ready) begin
        if (bcol_exp.size() == 0) $fatal(1, "unexpected bcol");
        if (trace)
          $display("[%0d] bcol %0d col %0d last %0d", cycle, bcol_seen, bcol.col, bcol.last);
        if (err_expected && (bcol_seen >= bcol_limit)) $fatal(1, "bcol at or past a bad index");
        if ({bcol.last, bcol.col} != bcol_exp[0]) begin
          $fatal(1, "bcol mismatch: got %h want %h", {bcol.last, bcol.col}, bcol_exp[0]);
        end
        bcol_seen++;
        last_bcol_cycle = cycle;
        void'(bcol_exp.pop_front());
      end
      if (err_valid) begin
        if (!err_expected) $fatal(1, "unexpected error event %p", err);
        if (err_seen) $fatal(1, "second error event");
        if ((err.code != StatusBadColidx) || (err.addr != err_addr_exp)) begin
          $fatal(1, "error event %p, want BAD_COLIDX at %h", err, err_addr_exp);
        end
        err_seen = 1'b1;
      end
    end
  end

  task automatic wait_cycles(int unsigned n);
    repeat (n) @(posedge clk);
  endtask

  task automatic start_command();
    @(posedge clk);
    cmd_start <= 1'b1;
    @(posedge clk);
    cmd_start <= 1'b0;
    stop_streams = 1'b0;
  endtask

  task automatic kill_and_wait();
    @(posedge clk);
    kill <= 1'b1;
    stop_streams = 1'b1;
    wait_cycles(2);
    while (!idle) @(posedge clk);
    wait_cycles(urand(5));
    plan_q.delete();
    aload_exp.delete();
    feed_exp.delete();
    kgrp_exp.delete();
    bcol_exp.delete();
    kill <= 1'b0;
    @(posedge clk);
    if (!idle) $fatal(1, "not idle after kill");
  endtask

  task automatic drain_command();
    longint unsigned limit;
    limit = cycle + 400000;
    while ((plan_q.size() > 0) || (aload_exp.size() > 0) || (feed_exp.size() > 0) ||
           (kgrp_exp.size() > 0) || (bcol_exp.size() > 0) || !idle) begin
      @(posedge clk);
      if (cycle > limit) begin
        $fatal(1, "command stuck: plan %0d aload %0d feed %0d kgrp %0d bcol %0d idle %0d",
               plan_q.size(), aload_exp.size(), feed_exp.size(), kgrp_exp.size(), bcol_exp.size(),
               idle);
      end
    end
    stop_streams = 1'b1;
  endtask

  initial begin
    int unsigned err_kind;
    longint unsigned total_members;
    longint unsigned total_cycles;
    longint unsigned total_groups;
    longint unsigned total_walk_cycles;
    longint unsigned total_merge_cycles;
    longint unsigned total_merge_members;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    if (!$value$plusargs("mode=%s", mode)) mode = "random";
    if (!$value$plusargs("ready=%d", ready_pct)) ready_pct = 100;
    if (!$value$plusargs("plan_rate=%d", plan_pct)) plan_pct = 100;
    if (!$value$plusargs("rsp_rate=%d", rsp_pct)) rsp_pct = 100;
    if (!$value$plusargs("latency=%d", latency)) latency = 300;
    if (!$value$plusargs("jitter=%d", jitter)) jitter = 100;
    if (!$value$plusargs("cmds=%d", cmds)) cmds = 3;
    if (!$value$plusargs("windows=%d", windows)) windows = 12;
    if (!$value$plusargs("watchdog=%d", watchdog)) watchdog = DefaultWatchdog;
    if (!$value$plusargs("err_kind=%d", err_kind)) err_kind = 0;
    symbolic = $test$plusargs("symbolic");
    trace = $test$plusargs("trace");
    if (!$value$plusargs("b_band=%d", b_band)) b_band = 4;
    $display("gemm_merge_tb: mode %s seed %0d ready %0d%%", mode, seed, ready_pct);

    rst_n = 1'b0;
    cmd_start = 1'b0;
    kill = 1'b0;
    cmd = '0;
    plan = '0;
    rsp = '0;
    stop_streams = 1'b1;
    err_expected = 1'b0;
    err_seen = 1'b0;
    cycle = 0;
    split_groups = 0;
    dropped_groups = 0;
    panel_groups = 0;
    wait_cycles(5);
    rst_n = 1'b1;
    wait_cycles(2);

    total_members = 0;
    total_cycles = 0;
    total_groups = 0;
    total_walk_cycles = 0;
    total_merge_cycles = 0;
    total_merge_members = 0;
    for (int unsigned c = 0; c < cmds; c++) begin
      build_command(c);
      err_expected = 1'b0;
      err_seen = 1'b0;
      bcol_seen = 0;
      beats_sent = 0;
      err_beat = (mode == "read_error") ? 50 + urand(200) : '1;
      if (mode == "error") inject_error(err_kind[0]);
      first_plan_cycle = 0;
      member_count = 0;
      kgrp_count = 0;
      merge_members = 0;
      start_command();
      if (mode == "error") begin
        longint unsigned limit;
        limit = cycle + 400000;
        while (!err_seen) begin
          @(posedge clk);
          if (cycle > limit) $fatal(1, "no BAD_COLIDX event");
        end
        wait_cycles(urand(200));
        kill_and_wait();
      end else if (mode == "read_error") begin
        // the walk stops on the failed beat and raises no index error
        while (beats_sent <= err_beat) @(posedge clk);
        wait_cycles(2000);
        if (err_seen) $fatal(1, "index error after a read error");
        $display("command %0d stopped after read error with %0d columns left", c, bcol_exp.size());
        if (bcol_exp.size() == 0) $fatal(1, "walk finished despite the read error");
        kill_and_wait();
      end else if (mode == "reset") begin
        wait_cycles(200 + urand(3000));
        $display("command %0d reset with %0d feed records left", c, feed_exp.size());
        stop_streams = 1'b1;
        @(posedge clk);
        rst_n = 1'b0;
        plan_q.delete();
        aload_exp.delete();
        feed_exp.delete();
        kgrp_exp.delete();
        bcol_exp.delete();
        wait_cycles(3);
        rst_n = 1'b1;
        @(posedge clk);
        if (!idle) $fatal(1, "not idle after reset");
      end else if (mode == "kill") begin
        wait_cycles(200 + urand(3000));
        $display("command %0d killed with %0d feed records left", c, feed_exp.size());
        kill_and_wait();
      end else begin
        drain_command();
        total_members += member_count;
        total_cycles += last_feed_cycle - first_plan_cycle;
        total_groups += kgrp_count;
        total_walk_cycles += last_bcol_cycle - first_plan_cycle;
        total_merge_cycles += last_merge_cycle - first_plan_cycle;
        total_merge_members += merge_members;
        $display("command %0d: %0d windows, %0d k-groups, %0d members in %0d cycles", c, windows,
                 groups_total, member_count, last_feed_cycle - first_plan_cycle);
      end
      aload_exp.delete();
      feed_exp.delete();
      kgrp_exp.delete();
      bcol_exp.delete();
    end

    if ((mode == "split") && (split_groups == 0)) $fatal(1, "no k-group above 16 members");
    if ((mode == "panel") && ((dropped_groups == 0) || (panel_groups == 0))) begin
      $fatal(1, "panel passes kept %0d and dropped %0d k-groups", panel_groups, dropped_groups);
    end
    if ((mode == "error") || (mode == "kill") || (mode == "read_error") || (mode == "reset")) begin
      // a clean command after the kills
      mode = "random";
      err_expected = 1'b0;
      bcol_seen = 0;
      build_command(cmds);
      start_command();
      drain_command();
    end

    if (mode == "perf") begin
      real rate;
      real per_window;
      rate = real'(total_members) / real'(total_cycles);
      per_window = real'(total_cycles) / real'(cmds * windows);
      $display("rate: %0d members in %0d cycles, %.3f members per cycle, %.1f cycles per window",
               total_members, total_cycles, rate, per_window);
      $display("merge: %0d members in %0d cycles, %.3f members per cycle", total_merge_members,
               total_merge_cycles, real'(total_merge_members) / real'(total_merge_cycles));
      $display("walk: %0d k-groups in %0d cycles, %.1f cycles per k-group", total_groups,
               total_walk_cycles, real'(total_walk_cycles) / real'(total_groups));
      if (per_window > 650.0) $fatal(1, "merge slower than the window compute time");
      if (real'(total_walk_cycles) / real'(total_groups) > 15.0) begin
        $fatal(1, "walk slower than one k-group per 15 cycles");
      end
    end
    $display("PASS");
    $finish;
  end

endmodule
