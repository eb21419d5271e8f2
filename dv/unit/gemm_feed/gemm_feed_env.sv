module gemm_feed_env #(
    parameter irz_pkg::irz_cfg_t Cfg = irz_pkg::IrzTestCfg
) (
    input logic clk,
    input logic run
);

  import irz_pkg::*;
  import gemm_feed_tb_pkg::*;

  localparam int unsigned NumUnits = Cfg.NumUnits;
  localparam int unsigned HalfBytes = Cfg.AwinBytes / 2;
  localparam int unsigned DefaultQuota = rd_quota(Cfg, RdALoad);

  typedef struct {
    irz_grp_load_t   load;
    longint unsigned row;
  } exp_grp_t;

  typedef struct {
    irz_bjob_t       job;
    bit              empty;
    longint unsigned col;
    int              win;
  } exp_unit_job_t;

  typedef struct {
    irz_blk_prod_t   prod;
    longint unsigned row;
    longint unsigned col;
  } exp_prod_t;

  typedef struct {
    longint unsigned addr;
    int unsigned     beats;
    longint unsigned due;
  } mem_req_t;

  // dut
  logic rst_n;
  logic cmd_start;
  logic kill;
  logic idle;
  irz_cmd_t cmd;
  logic aload_valid;
  logic aload_ready;
  irz_gemm_aload_t aload;
  logic feed_valid;
  logic feed_ready;
  irz_gemm_feed_t feed;
  logic bblk_valid;
  logic bblk_ready;
  irz_gemm_bblk_t bblk;
  logic rd_req_valid;
  logic rd_req_ready;
  irz_rd_req_t rd_req;
  logic rd_rsp_valid;
  logic rd_rsp_ready;
  irz_rd_rsp_t rd_rsp;
  logic grp_valid;
  logic grp_ready;
  irz_grp_load_t grp;
  logic [NumUnits-1:0] bjob_valid;
  logic [NumUnits-1:0] bjob_ready;
  irz_bjob_t bjob[NumUnits];
  logic wctl_valid;
  logic wctl_ready;
  irz_gemm_wctl_t wctl;

  irz_gemm_feed #(
      .Cfg(Cfg)
  ) u_dut (
      .clk_i           (clk),
      .rst_ni          (rst_n),
      .cmd_start_i     (cmd_start),
      .cmd_i           (cmd),
      .kill_i          (kill),
      .idle_o          (idle),
      .aload_valid_i   (aload_valid),
      .aload_ready_o   (aload_ready),
      .aload_i         (aload),
      .feed_valid_i    (feed_valid),
      .feed_ready_o    (feed_ready),
      .feed_i          (feed),
      .bblk_valid_i    (bblk_valid),
      .bblk_ready_o    (bblk_ready),
      .bblk_i          (bblk),
      .a_rd_req_valid_o(rd_req_valid),
      .a_rd_req_ready_i(rd_req_ready),
      .a_rd_req_o      (rd_req),
      .a_rd_rsp_valid_i(rd_rsp_valid),
      .a_rd_rsp_ready_o(rd_rsp_ready),
      .a_rd_rsp_i      (rd_rsp),
      .grp_valid_o     (grp_valid),
      .grp_ready_i     (grp_ready),
      .grp_o           (grp),
      .bjob_valid_o    (bjob_valid),
      .bjob_ready_i    (bjob_ready),
      .bjob_o          (bjob),
      .wctl_valid_o    (wctl_valid),
      .wctl_ready_i    (wctl_ready),
      .wctl_o          (wctl)
  );

  // stimulus and expectations of one command
  irz_gemm_aload_t aload_q[$];
  irz_gemm_feed_t feed_q[$];
  irz_gemm_bblk_t bblk_q[$];
  exp_grp_t grp_exp[$];
  exp_unit_job_t job_exp[NumUnits][$];
  exp_prod_t prod_exp[NumUnits][$];
  irz_gemm_wctl_t wctl_exp[$];

  bit driving;
  bit symbolic;
  int unsigned shift;
  int unsigned block_bytes;
  longint unsigned a_base;
  longint unsigned m_dim;
  longint unsigned n_dim;
  int unsigned group_count;
  int unsigned win_count;
  int errors;
  longint unsigned cycle;
  longint unsigned product_count;
  longint unsigned first_product;
  longint unsigned last_product;

  always @(posedge clk) cycle <= cycle + 1;

  // coverage counters of the cases the random tests aim at
  longint unsigned ring_full_cycles;
  longint unsigned bank_conflicts;
  longint unsigned empty_jobs_held;
  longint unsigned kill_reads_open;
  longint unsigned wrap_writes;
  longint unsigned start_accepted;
  longint unsigned start_gap_sum;
  longint unsigned start_gap_max;
  longint unsigned start_count;
  bit waiting_first_job;

  always @(posedge clk) begin
    if (rst_n && !kill) begin
      if (u_dut.u_load.busy_q && !u_dut.u_load.fits) ring_full_cycles++;
      if (u_dut.u_load.write_valid && !u_dut.u_load.wr_ready_i) bank_conflicts++;
      if (u_dut.u_load.wr_fire && u_dut.u_load.wrapping) wrap_writes++;
      if (wctl_valid && wctl_ready && !wctl.finish) begin
        start_accepted = cycle;
        waiting_first_job = 1'b1;
      end else if (waiting_first_job && (bjob_valid & bjob_ready) != 0) begin
        waiting_first_job = 1'b0;
        start_gap_sum += cycle - start_accepted;
        if (cycle - start_accepted > start_gap_max) start_gap_max = cycle - start_accepted;
        start_count++;
      end
      for (int u = 0; u < NumUnits; u++) begin
        if (u_dut.u_dispatch.queue_valid[u] && !bjob_valid[u]) empty_jobs_held++;
      end
    end
  end

  task automatic fail(string msg);
    errors++;
    if (errors < 20) begin
      $display("gemm_feed_tb: ERROR at cycle %0d: %s", cycle, msg);
    end
  endtask

  // input drivers, valid held until taken
  always @(posedge clk) begin
    if (!rst_n || kill || !driving) begin
      aload_valid <= 1'b0;
      feed_valid  <= 1'b0;
      bblk_valid  <= 1'b0;
    end else begin
      if (aload_valid && aload_ready) void'(aload_q.pop_front());
      if (feed_valid && feed_ready) void'(feed_q.pop_front());
      if (bblk_valid && bblk_ready) void'(bblk_q.pop_front());
      if (!(aload_valid && !aload_ready)) begin
        aload_valid <= (aload_q.size() > (aload_valid && aload_ready ? 0 : 0)) && !chance(tb_gap);
        if (aload_q.size() > 0) aload <= aload_q[0];
      end
      if (!(feed_valid && !feed_ready)) begin
        feed_valid <= (feed_q.size() > 0) && !chance(tb_gap);
        if (feed_q.size() > 0) feed <= feed_q[0];
      end
      if (!(bblk_valid && !bblk_ready)) begin
        bblk_valid <= (bblk_q.size() > 0) && !chance(tb_gap);
        if (bblk_q.size() > 0) bblk <= bblk_q[0];
      end
    end
  end

  // read client memory: in-order return, per-port id quota, latency plus jitter
  mem_req_t mem_q[$];
  int unsigned quota;
  int unsigned member_percent;
  int unsigned outstanding[4];
  int unsigned rsp_beat;
  bit req_stall;

  always_comb begin
    rd_req_ready = !req_stall && !kill && rst_n && (outstanding[rd_req.addr[9:8]] < quota);
  end

  always @(posedge clk) begin
    if (!rst_n || kill) begin
      mem_q.delete();
      outstanding <= '{default: 0};
      rd_rsp_valid <= 1'b0;
      rsp_beat <= 0;
      req_stall <= 1'b0;
    end else begin
      int unsigned beat;
      beat = rsp_beat;
      req_stall <= chance(tb_gap);
      if (rd_req_valid && rd_req_ready) begin
        mem_req_t r;
        if (rd_req.addr[5:0] != 0 || 32'(rd_req.addr[7:6]) + 32'(rd_req.len) > 3) begin
          fail($sformatf("bad read request %h len %0d", rd_req.addr, rd_req.len));
        end
        r.addr  = rd_req.addr;
        r.beats = 32'(rd_req.len) + 1;
        r.due   = cycle + tb_latency + (tb_jitter > 0 ? $urandom % (tb_jitter + 1) : 0);
        mem_q.push_back(r);
        outstanding[rd_req.addr[9:8]] <= outstanding[rd_req.addr[9:8]] + 1;
      end
      if (rd_rsp_valid && rd_rsp_ready) begin
        if (rd_rsp.last) begin
          outstanding[mem_q[0].addr[9:8]] <= outstanding[mem_q[0].addr[9:8]] - 1 +
              ((rd_req_valid && rd_req_ready && rd_req.addr[9:8] == mem_q[0].addr[9:8]) ? 1 : 0);
          void'(mem_q.pop_front());
          beat = 0;
        end else begin
          beat++;
        end
      end
      rsp_beat <= beat;
      if (!(rd_rsp_valid && !rd_rsp_ready)) begin
        rd_rsp_valid <= 1'b0;
        if (mem_q.size() > 0 && mem_q[0].due <= cycle && !chance(tb_gap)) begin
          rd_rsp_valid <= 1'b1;
          rd_rsp.data  <= mem_beat(mem_q[0].addr + 64 * beat);
          rd_rsp.last  <= (beat + 1 == mem_q[0].beats);
          rd_rsp.err   <= 1'b0;
        end
      end
    end
  end

  // block array model: the group buffers and their release as in irz_block_array, with the real
  // issue stage of every unit
  bit [1:0] grp_full;
  bit [1:0][NumUnits-1:0] released;
  bit [RawBlockW-1:0] buf_a[2][GroupSlots];
  bit [3:0] buf_rmask[2][GroupSlots];
  bit [BlkRowTagW-1:0] buf_row[2][GroupSlots];
  bit [NumUnits-1:0] acc_stall;
  bit grp_stall;
  logic [NumUnits-1:0] issue_job_ready;
  logic [NumUnits-1:0] issue_idle;
  logic [NumUnits-1:0] prod_valid;
  logic [NumUnits-1:0] prod_ready;
  logic [NumUnits-1:0] release_valid;
  logic [NumUnits-1:0] release_buf;
  irz_blk_prod_t prod[NumUnits];

  always_comb begin
    grp_ready = !grp_full[grp.group_buf] && !grp_stall && !kill && rst_n;
  end

  for (genvar u = 0; u < NumUnits; u++) begin : g_issue
    logic [1:0] usable;
    logic slot_buf;
    logic [GroupSlotW-1:0] slot;

    assign usable[0] = grp_full[0] && !released[0][u];
    assign usable[1] = grp_full[1] && !released[1][u];
    assign bjob_ready[u] = issue_job_ready[u] && !kill && rst_n;
    assign prod_ready[u] = !acc_stall[u] && !kill;

    irz_block_issue u_issue (
        .clk_i          (clk),
        .rst_ni         (rst_n),
        .flush_i        (kill),
        .job_valid_i    (bjob_valid[u] && !kill && rst_n),
        .job_ready_o    (issue_job_ready[u]),
        .job_i          (bjob[u]),
        .group_full_i   (usable),
        .slot_buf_o     (slot_buf),
        .slot_o         (slot),
        .slot_a_i       (buf_a[slot_buf][slot]),
        .slot_rmask_i   (buf_rmask[slot_buf][slot]),
        .slot_row_i     (buf_row[slot_buf][slot]),
        .prod_valid_o   (prod_valid[u]),
        .prod_ready_i   (prod_ready[u]),
        .prod_o         (prod[u]),
        .release_valid_o(release_valid[u]),
        .release_buf_o  (release_buf[u]),
        .idle_o         (issue_idle[u])
    );
  end

  // window control model
  bit wctl_stall;
  bit win_open;
  bit win_half;
  int win_index;
  int jobs_taken;

  assign wctl_ready = !wctl_stall && !kill && rst_n;

  always @(posedge clk) begin
    if (!rst_n || kill) begin
      grp_full   <= '0;
      released   <= '0;
      grp_stall  <= 1'b0;
      acc_stall  <= '0;
      wctl_stall <= 1'b0;
      win_open   <= 1'b0;
      win_index  <= 0;
    end else begin
      bit [1:0][NumUnits-1:0] rel;
      bit [1:0] full;
      rel  = released;
      full = grp_full;
      grp_stall  <= chance(tb_gap);
      wctl_stall <= chance(tb_gap);
      for (int u = 0; u < NumUnits; u++) begin
        acc_stall[u] <= chance(tb_gap);
      end

      if (tb_trace) begin
        if (grp_valid && grp_ready)
          $display("%0d grp buf %0d slot %0d last %0d", cycle, grp.group_buf, grp.slot, grp.last);
        for (int u = 0; u < NumUnits; u++) begin
          if (bjob_valid[u] && bjob_ready[u])
            $display(
                "%0d job u%0d buf %0d members %h done %0d",
                cycle,
                u,
                bjob[u].group_buf,
                bjob[u].members,
                bjob[u].group_done
            );
          if (release_valid[u]) $display("%0d release u%0d buf %0d", cycle, u, release_buf[u]);
        end
        if (wctl_valid && wctl_ready) $display("%0d wctl finish %0d", cycle, wctl.finish);
      end

      // group loads
      if (grp_valid && grp_ready) begin
        buf_a[grp.group_buf][grp.slot] <= grp.a;
        buf_rmask[grp.group_buf][grp.slot] <= grp.rmask;
        buf_row[grp.group_buf][grp.slot] <= grp.row;
        if (grp_exp.size() == 0) begin
          fail("unexpected group load");
        end else begin
          exp_grp_t e;
          e = grp_exp.pop_front();
          e.load.rmask = lane_mask(e.row, m_dim);
          if (grp !== e.load) begin
            fail($sformatf(
                 "group load: got buf %0d slot %0d last %0d rmask %h row %0d a %h",
                 grp.group_buf,
                 grp.slot,
                 grp.last,
                 grp.rmask,
                 grp.row,
                 grp.a[63:0]
                 ));
            fail($sformatf(
                 "group load: exp buf %0d slot %0d last %0d rmask %h row %0d a %h",
                 e.load.group_buf,
                 e.load.slot,
                 e.load.last,
                 e.load.rmask,
                 e.load.row,
                 e.load.a[63:0]
                 ));
          end
        end
      end

      // units
      for (int u = 0; u < NumUnits; u++) begin
        if (prod_valid[u] && prod_ready[u]) begin
          check_product(u);
          product_count++;
          if (first_product == 0) first_product = cycle;
          last_product = cycle;
        end
        if (release_valid[u]) begin
          rel[release_buf[u]][u] = 1'b1;
        end
        if (bjob_valid[u] && bjob_ready[u]) begin
          check_job(u);
        end
      end
      for (int b = 0; b < 2; b++) begin
        if (&rel[b]) begin
          full[b] = 1'b0;
          rel[b]  = '0;
        end else if (grp_valid && grp_ready && grp.last && grp.group_buf == 1'(b)) begin
          full[b] = 1'b1;
        end
      end
      grp_full <= full;
      released <= rel;

      // window control
      if (cmd_start) begin
        win_index <= 0;
        if (win_open) fail("command start with a window open");
      end
      if (wctl_valid && wctl_ready) begin
        if (wctl_exp.size() == 0) begin
          fail("unexpected wctl");
        end else begin
          irz_gemm_wctl_t e;
          e = wctl_exp.pop_front();
          if (wctl !== e) begin
            fail($sformatf(
                 "wctl: got finish %0d row0 %0d products %0d, exp finish %0d row0 %0d products %0d",
                 wctl.finish,
                 wctl.win.row0,
                 wctl.products,
                 e.finish,
                 e.win.row0,
                 e.products
                 ));
          end
          if (wctl.finish) begin
            for (int u = 0; u < NumUnits; u++) begin
              if (job_exp[u].size() > 0 && job_exp[u][0].win <= win_index) begin
                fail($sformatf("window %0d finished before unit %0d took its jobs", win_index, u));
              end
            end
            win_open  <= 1'b0;
            win_index <= win_index + 1;
          end else begin
            if (win_open) fail("window start while a window is open");
            win_open <= 1'b1;
            win_half <= wctl.win.half;
          end
        end
      end
    end
  end

  task automatic check_product(int u);
    exp_prod_t e;
    if (prod_exp[u].size() == 0) begin
      fail($sformatf("unexpected product on unit %0d", u));
      return;
    end
    e = prod_exp[u].pop_front();
    e.prod.rmask = lane_mask(e.row, m_dim);
    e.prod.cmask = lane_mask(e.col, n_dim);
    if (prod[u] !== e.prod) begin
      fail($sformatf(
           "unit %0d product: got row %0d col %0d half %0d a %h b %h, exp row %0d col %0d half %0d a %h b %h",
           u,
           prod[u].tag.row,
           prod[u].tag.col,
           prod[u].tag.half,
           prod[u].a[63:0],
           prod[u].b[63:0],
           e.prod.tag.row,
           e.prod.tag.col,
           e.prod.tag.half,
           e.prod.a[63:0],
           e.prod.b[63:0]
           ));
    end
  endtask

  task automatic check_job(int u);
    exp_unit_job_t e;
    irz_bjob_t got;
    got = bjob[u];
    if (!win_open) begin
      fail($sformatf("unit %0d took a job outside a started window", u));
    end
    if (job_exp[u].size() == 0) begin
      fail($sformatf("unexpected job for unit %0d", u));
      return;
    end
    e = job_exp[u].pop_front();
    if (e.win != win_index) begin
      fail($sformatf("unit %0d job of window %0d in window %0d", u, e.win, win_index));
    end
    if (e.empty) begin
      if (got.members != 0 || !got.group_done || got.group_buf != e.job.group_buf) begin
        fail($sformatf(
             "unit %0d: expected empty job on buffer %0d, got members %h done %0d buf %0d",
             u,
             e.job.group_buf,
             got.members,
             got.group_done,
             got.group_buf
             ));
      end
    end else begin
      e.job.cmask = lane_mask(e.col, n_dim);
      if (got !== e.job) begin
        fail($sformatf(
             "unit %0d job: got col %0d half %0d buf %0d members %h done %0d cmask %h kmask %h",
             u,
             got.col,
             got.half,
             got.group_buf,
             got.members,
             got.group_done,
             got.cmask,
             got.kmask
             ));
        fail($sformatf(
             "unit %0d job: exp col %0d half %0d buf %0d members %h done %0d cmask %h kmask %h",
             u,
             e.job.col,
             e.job.half,
             e.job.group_buf,
             e.job.members,
             e.job.group_done,
             e.job.cmask,
             e.job.kmask
             ));
      end
    end
  endtask

  // workload construction
  task automatic add_group(irz_gemm_win_t win, longint unsigned pos[$], int unsigned row[$],
                           longint unsigned cols[$], ref longint unsigned products);
    irz_gemm_feed_t f;
    irz_gemm_bblk_t b;
    bit [GroupSlots-1:0] members;
    bit [3:0] kmask;
    int last_of_unit[NumUnits];
    bit group_buf;
    group_buf = 1'(group_count);
    group_count++;
    members = '0;
    for (int s = 0; s < pos.size(); s++) begin
      exp_grp_t g;
      f = '0;
      f.kind = FeedMember;
      f.win = win;
      f.pos = BlkIdxW'(pos[s]);
      f.row = BlkRowTagW'(row[s]);
      f.last = (s == pos.size() - 1);
      feed_q.push_back(f);
      g.load.group_buf = group_buf;
      g.load.slot = GroupSlotW'(s);
      g.load.last = f.last;
      g.load.a = symbolic ? '0 : a_block(a_base, pos[s], block_bytes);
      g.load.rmask = '0;
      g.load.row = f.row;
      g.row = longint'(win.row0) + row[s];
      grp_exp.push_back(g);
      members[s] = 1'b1;
    end
    kmask = 4'($urandom_range(1, 15));
    for (int u = 0; u < NumUnits; u++) last_of_unit[u] = -1;
    for (int i = 0; i < cols.size(); i++) last_of_unit[cols[i]%NumUnits] = i;
    for (int i = 0; i < cols.size(); i++) begin
      exp_unit_job_t j;
      int u;
      u = int'(cols[i] % NumUnits);
      b.b = symbolic ? '0 : {$urandom, $urandom, $urandom, $urandom, RawBlockW'($urandom)};
      b.col = BlkDimW'(cols[i]);
      b.kmask = kmask;
      b.last = (i == cols.size() - 1);
      bblk_q.push_back(b);
      j.job.b = b.b;
      j.job.kmask = kmask;
      j.job.cmask = '0;
      j.job.col = BlkColTagW'(cols[i] - win.col_base);
      j.job.half = win.half;
      j.job.group_buf = group_buf;
      j.job.members = members;
      j.job.group_done = (last_of_unit[u] == i);
      j.empty = 1'b0;
      j.col = cols[i];
      j.win = win_count;
      job_exp[u].push_back(j);
      for (int m = 0; m < pos.size(); m++) begin
        exp_prod_t p;
        p.prod.a = symbolic ? '0 : a_block(a_base, pos[m], block_bytes);
        p.prod.b = b.b;
        p.prod.kmask = kmask;
        p.prod.rmask = '0;
        p.prod.cmask = '0;
        p.prod.spmv = 1'b0;
        p.prod.tag.half = win.half;
        p.prod.tag.row = BlkRowTagW'(row[m]);
        p.prod.tag.col = BlkColTagW'(cols[i] - win.col_base);
        p.row = longint'(win.row0) + row[m];
        p.col = cols[i];
        prod_exp[u].push_back(p);
      end
    end
    for (int u = 0; u < NumUnits; u++) begin
      if (last_of_unit[u] < 0) begin
        exp_unit_job_t j;
        j.job = '0;
        j.job.group_buf = group_buf;
        j.job.group_done = 1'b1;
        j.empty = 1'b1;
        j.col = 0;
        j.win = win_count;
        job_exp[u].push_back(j);
      end
    end
    products += pos.size() * cols.size();
  endtask

  task automatic start_window(irz_gemm_win_t win, longint unsigned first, longint unsigned count);
    irz_gemm_feed_t f;
    irz_gemm_wctl_t w;
    if (!symbolic) begin
      irz_gemm_aload_t a;
      a.half  = win.half;
      a.fifo  = win.fifo;
      a.first = BlkIdxW'(first);
      a.count = BlkIdxW'(count);
      aload_q.push_back(a);
    end
    f = '0;
    f.kind = FeedWinStart;
    f.win = win;
    feed_q.push_back(f);
    w = '0;
    w.win = win;
    wctl_exp.push_back(w);
  endtask

  task automatic end_window(irz_gemm_win_t win, longint unsigned products);
    irz_gemm_feed_t f;
    irz_gemm_wctl_t w;
    f = '0;
    f.kind = FeedWinEnd;
    f.win = win;
    feed_q.push_back(f);
    w.finish = 1'b1;
    w.win = win;
    w.products = WinProductW'(products);
    wctl_exp.push_back(w);
    win_count++;
  endtask

  function automatic void random_cols(longint unsigned base, int unsigned span, int unsigned most,
                                      ref longint unsigned cols[$]);
    int unsigned n;
    cols.delete();
    n = $urandom_range(1, most);
    for (int unsigned c = 0; c < span && cols.size() < n; c++) begin
      if ($urandom_range(0, span - 1) < n) cols.push_back(base + c);
    end
    if (cols.size() == 0) cols.push_back(base + $urandom_range(0, span - 1));
  endfunction

  // a window of up to 32 rows whose A blocks fit the half, or a one-row window in panel passes
  task automatic build_random(int unsigned windows, int unsigned fifo_percent,
                              int unsigned max_rows);
    longint unsigned pos;
    longint unsigned row0;
    bit half;
    int unsigned acc_half;
    pos = chance(30) ? (64'h8000_0000 - 64'($urandom_range(0, 3000))) : 64'($urandom_range(0, 500));
    row0 = chance(30) ? (64'h1000_0000 - 64'($urandom_range(100, 3000))) : 0;
    half = 1'b0;
    acc_half = acc_half_blocks(Cfg, shift == 3);
    for (int unsigned w = 0; w < windows; w++) begin
      if (chance(fifo_percent)) begin
        longint unsigned count;
        int unsigned passes;
        longint unsigned first;
        count  = $urandom_range(1, 3 * HalfBytes / block_bytes + 8);
        first  = pos;
        passes = $urandom_range(1, 3);
        for (int unsigned p = 0; p < passes; p++) begin
          irz_gemm_win_t   win;
          longint unsigned products;
          longint unsigned col_base;
          col_base = 64'(p) * acc_half + 8 * $urandom_range(0, 3);
          win = '0;
          win.half = half;
          win.row0 = BlkDimW'(row0);
          win.rows = 1;
          win.wlog = 0;
          win.col_base = BlkDimW'(col_base);
          win.first_panel = (p == 0);
          win.last_panel = (p == passes - 1);
          win.fifo = 1'b1;
          start_window(win, first, count);
          products = 0;
          for (longint unsigned q = first; q < first + count; q++) begin
            if (chance(member_percent)) begin
              longint unsigned gpos[$];
              int unsigned grow[$];
              longint unsigned cols[$];
              gpos.push_back(q);
              grow.push_back(0);
              random_cols(col_base, 24, 6, cols);
              add_group(win, gpos, grow, cols, products);
            end
          end
          end_window(win, products);
          half = !half;
        end
        pos += count;
        row0 += 1;
      end else begin
        irz_gemm_win_t win;
        int unsigned rows;
        int unsigned wlog;
        longint unsigned col_base;
        longint unsigned budget;
        longint unsigned first;
        longint unsigned count;
        longint unsigned products;
        bit [63:0] row_ks[32];
        int unsigned popular;
        int unsigned density;
        rows = $urandom_range(1, max_rows);
        wlog = $clog2(rows);
        col_base = 8 * $urandom_range(0, 20);
        // the window former's limit, so a window can need one beat more than the half
        budget = HalfBytes / block_bytes;
        if (budget > MergeEntries) budget = MergeEntries;
        popular = chance(30) ? $urandom_range(0, 63) : 64;
        density = chance(25) ? 70 : 8;
        count   = 0;
        for (int unsigned r = 0; r < rows; r++) begin
          row_ks[r] = 0;
          for (int unsigned k = 0; k < 64; k++) begin
            if ((chance(density) || k == popular) && count < budget) begin
              row_ks[r][k] = 1'b1;
              count++;
            end
          end
        end
        first = pos;
        win = '0;
        win.half = half;
        win.row0 = BlkDimW'(row0);
        win.rows = WinRowsW'(rows);
        win.wlog = WinLogW'(wlog);
        win.col_base = BlkDimW'(col_base);
        win.first_panel = 1'b1;
        win.last_panel = 1'b1;
        start_window(win, first, count);
        products = 0;
        for (int unsigned k = 0; k < 64; k++) begin
          longint unsigned gpos[$];
          int unsigned grow[$];
          longint unsigned cols[$];
          bit keep;
          longint unsigned p;
          keep = chance(85);
          p = first;
          for (int unsigned r = 0; r < rows; r++) begin
            for (int unsigned kk = 0; kk < 64; kk++) begin
              if (row_ks[r][kk]) begin
                if (kk == k) begin
                  gpos.push_back(p);
                  grow.push_back(r);
                end
                p++;
              end
            end
            if (keep && gpos.size() == GroupSlots) begin
              random_cols(col_base, (acc_half >> wlog) < 40 ? (acc_half >> wlog) : 40, 10, cols);
              add_group(win, gpos, grow, cols, products);
              gpos.delete();
              grow.delete();
            end
          end
          if (keep && gpos.size() > 0) begin
            random_cols(col_base, (acc_half >> wlog) < 40 ? (acc_half >> wlog) : 40, 10, cols);
            add_group(win, gpos, grow, cols, products);
          end
        end
        end_window(win, products);
        half = !half;
        pos += count;
        row0 += rows;
      end
    end
    m_dim = 4 * row0 - $urandom_range(0, 3);
    n_dim = 4 * $urandom_range(20, 200) - $urandom_range(0, 3);
  endtask

  // spmm form: one-row fifo windows in passes of up to H columns, one member per k-group, empty rows
  task automatic build_spmm(int unsigned rows);
    longint unsigned pos;
    longint unsigned nb;
    bit half;
    int unsigned acc_half;
    int unsigned pick;
    int unsigned min_count;
    pos = chance(30) ? (64'h8000_0000 - 64'($urandom_range(0, 3000))) : 64'($urandom_range(0, 500));
    half = 1'b0;
    acc_half = acc_half_blocks(Cfg, shift == 3);
    pick = $urandom_range(0, 3);
    case (pick)
      0: nb = 1;
      1: nb = 2;
      2: nb = $urandom_range(3, 60);
      default: nb = acc_half + $urandom_range(1, 40);
    endcase
    if ($value$plusargs("spmm_nb=%d", nb)) $display("gemm_feed_tb: spmm nb %0d", nb);
    if (!$value$plusargs("spmm_min=%d", min_count)) min_count = 1;
    for (int unsigned r = 0; r < rows; r++) begin
      longint unsigned count;
      int unsigned passes;
      count = chance(20) ? 0 : $urandom_range(1, 3 * HalfBytes / block_bytes + 8);
      if (min_count > 1) count = $urandom_range(min_count, 2 * min_count);
      if (nb > acc_half && count > 6) count = $urandom_range(1, 6);
      passes = int'((nb + acc_half - 1) / acc_half);
      for (int unsigned p = 0; p < passes; p++) begin
        irz_gemm_win_t   win;
        longint unsigned products;
        longint unsigned col_base;
        longint unsigned col_count;
        col_base = 64'(p) * acc_half;
        col_count = (nb - col_base < acc_half) ? nb - col_base : acc_half;
        win = '0;
        win.half = half;
        win.row0 = BlkDimW'(r);
        win.rows = 1;
        win.wlog = 0;
        win.col_base = BlkDimW'(col_base);
        win.first_panel = (p == 0);
        win.last_panel = (p == passes - 1);
        win.fifo = 1'b1;
        start_window(win, pos, count);
        products = 0;
        for (longint unsigned q = pos; q < pos + count; q++) begin
          longint unsigned gpos[$];
          int unsigned grow[$];
          longint unsigned cols[$];
          gpos.push_back(q);
          grow.push_back(0);
          for (longint unsigned c = 0; c < col_count; c++) cols.push_back(col_base + c);
          add_group(win, gpos, grow, cols, products);
        end
        end_window(win, products);
        half = !half;
      end
      pos += count;
    end
    m_dim = 4 * rows - $urandom_range(0, 3);
    n_dim = 4 * nb - $urandom_range(0, 3);
  endtask

  // block (i, k) for |i - k| <= 4, 32-row windows
  task automatic build_banded(int unsigned block_rows);
    longint unsigned row_start[$];
    longint unsigned p;
    bit half;
    p = 0;
    for (int i = 0; i < int'(block_rows); i++) begin
      row_start.push_back(p);
      for (int k = i - 4; k <= i + 4; k++) begin
        if (k >= 0 && k < int'(block_rows)) p++;
      end
    end
    row_start.push_back(p);
    half = 1'b0;
    for (int row0 = 0; row0 < int'(block_rows); row0 += 32) begin
      irz_gemm_win_t win;
      longint unsigned products;
      int rows;
      int min_col;
      rows = (block_rows - row0 < 32) ? int'(block_rows) - row0 : 32;
      min_col = (row0 - 8 < 0) ? 0 : row0 - 8;
      win = '0;
      win.half = half;
      win.row0 = BlkDimW'(row0);
      win.rows = WinRowsW'(rows);
      win.wlog = WinLogW'($clog2(rows));
      win.col_base = BlkDimW'(min_col & ~7);
      win.first_panel = 1'b1;
      win.last_panel = 1'b1;
      start_window(win, row_start[row0], row_start[row0+rows] - row_start[row0]);
      products = 0;
      for (int k = row0 - 4; k < row0 + rows + 4; k++) begin
        longint unsigned gpos[$];
        int unsigned grow[$];
        longint unsigned cols[$];
        if (k < 0 || k >= int'(block_rows)) continue;
        for (int i = row0; i < row0 + rows; i++) begin
          if (i - k <= 4 && k - i <= 4) begin
            int first_k;
            first_k = (i - 4 < 0) ? 0 : i - 4;
            gpos.push_back(row_start[i] + longint'(k - first_k));
            grow.push_back(i - row0);
          end
        end
        for (int j = k - 4; j <= k + 4; j++) begin
          if (j >= 0 && j < int'(block_rows)) cols.push_back(j);
        end
        if (gpos.size() > 0) add_group(win, gpos, grow, cols, products);
      end
      end_window(win, products);
      half = !half;
    end
    m_dim = 4 * block_rows;
    n_dim = 4 * block_rows;
  endtask

  task automatic clear_workload();
    aload_q.delete();
    feed_q.delete();
    bblk_q.delete();
    grp_exp.delete();
    for (int u = 0; u < NumUnits; u++) begin
      job_exp[u].delete();
      prod_exp[u].delete();
    end
    wctl_exp.delete();
    group_count = 0;
    win_count   = 0;
  endtask

  function automatic bit workload_done();
    bit done;
    done = (aload_q.size() == 0) && (feed_q.size() == 0) && (bblk_q.size() == 0) &&
        (grp_exp.size() == 0) && (wctl_exp.size() == 0) && idle;
    for (int u = 0; u < NumUnits; u++)
    done &= (job_exp[u].size() == 0) && (prod_exp[u].size() == 0) && issue_idle[u];
    return done;
  endfunction

  task automatic start_command(string dtype_name, bit is_symbolic);
    irz_dtype_e dtype;
    case (dtype_name)
      "fp64":  dtype = TypeFp64;
      "bf16":  dtype = TypeBf16;
      "int8":  dtype = TypeInt8;
      default: dtype = TypeFp32;
    endcase
    symbolic = is_symbolic;
    shift = int'(elem_shift_in(dtype));
    block_bytes = 16 << shift;
    a_base = (chance(50) ? 64'h0000_0040_0000_0000 : 64'h0000_0000_1000_0000) +
        64'($urandom_range(0, 4095)) * 64;
    cmd = '0;
    cmd.desc.opcode = is_symbolic ? 8'(OpSymbolic) : 8'(OpSpgemm);
    cmd.desc.dtype = 4'(dtype);
    cmd.desc.a_values = a_base;
  endtask

  task automatic pulse_start();
    cmd.desc.m = 32'(m_dim);
    cmd.desc.n = 32'(n_dim);
    @(posedge clk);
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
    if (!ok) begin
      fail($sformatf(
           "no end: feed %0d bblk %0d aload %0d grp %0d wctl %0d idle %0d",
           feed_q.size(),
           bblk_q.size(),
           aload_q.size(),
           grp_exp.size(),
           wctl_exp.size(),
           idle
           ));
      $display(
          "  load: armed %b written %0d %0d end %0d %0d free %0d %0d busy %0d ready %0d gen_beat %0d left %0d tag %0d",
          u_dut.u_load.armed_q, u_dut.u_load.written_q[0], u_dut.u_load.written_q[1],
          u_dut.u_load.end_q[0], u_dut.u_load.end_q[1], u_dut.u_load.free_q[0],
          u_dut.u_load.free_q[1], u_dut.u_load.busy_q, u_dut.u_load.ready_valid_q,
          u_dut.u_load.gen_beat_q, u_dut.u_load.gen_left_q, u_dut.u_load.tag_valid);
      $display(
          "  member: head %0d mem %0d end %0d half %0d beat %0d info %0d kind %0d grp %0d full %b rel %b",
          u_dut.u_member.head_valid, u_dut.u_member.queued_valid, u_dut.u_member.queued.win_end,
          u_dut.u_member.queued.half, u_dut.u_member.queued.first_beat,
          u_dut.u_member.info_valid_o, u_dut.u_member.info_o.kind, grp_valid, grp_full, released);
      $display(
          "  grp buf %0d slot %0d ready %0d; unit0 buf %0d members %h; data %0d credit %0d present %0d",
          grp.group_buf, grp.slot, grp_ready, g_issue[0].u_issue.buf_q,
          g_issue[0].u_issue.members_q, u_dut.u_member.data_valid_q, u_dut.u_member.credit,
          u_dut.u_member.present);
      $display("  dispatch: held %b closed %b queue %b blk %0d issue idle %b",
               u_dut.u_dispatch.held_valid,
               {u_dut.u_dispatch.g_queue[3].u_job_queue.held_closed_q,
                u_dut.u_dispatch.g_queue[2].u_job_queue.held_closed_q,
                u_dut.u_dispatch.g_queue[1].u_job_queue.held_closed_q,
                u_dut.u_dispatch.g_queue[0].u_job_queue.held_closed_q},
               u_dut.u_dispatch.queue_valid, u_dut.u_dispatch.u_intake.blk_valid, issue_idle);
    end
  endtask

  initial begin
    string test;
    string dtype_name;
    int unsigned windows;
    bit ok;
    rst_n = 1'b0;
    cmd_start = 1'b0;
    kill = 1'b0;
    driving = 1'b0;
    errors = 0;
    cycle = 0;
    ring_full_cycles = 0;
    bank_conflicts = 0;
    empty_jobs_held = 0;
    wrap_writes = 0;
    start_gap_sum = 0;
    start_gap_max = 0;
    start_count = 0;
    waiting_first_job = 0;
    product_count = 0;
    first_product = 0;
    last_product = 0;
    cmd = '0;
    wait (run);
    if (!$value$plusargs("test=%s", test)) test = "random";
    if (!$value$plusargs("dtype=%s", dtype_name)) dtype_name = "fp32";
    if (!$value$plusargs("windows=%d", windows)) windows = 12;
    if (!$value$plusargs("quota=%d", quota)) quota = DefaultQuota;
    if (!$value$plusargs("members=%d", member_percent)) member_percent = 60;
    repeat (5) @(posedge clk);
    rst_n <= 1'b1;
    repeat (3) @(posedge clk);

    if (test == "kill") begin
      clear_workload();
      start_command(dtype_name, 1'b0);
      build_random(windows, 30, 16);
      pulse_start();
      repeat ($urandom_range(300, 3000)) @(posedge clk);
      kill <= 1'b1;
      driving <= 1'b0;
      kill_reads_open = mem_q.size();
      $display("gemm_feed_tb: kill at cycle %0d with %0d bursts outstanding, %0d products so far",
               cycle, kill_reads_open, product_count);
      @(posedge clk);
      clear_workload();
      while (!idle) @(posedge clk);
      repeat ($urandom_range(0, 5)) @(posedge clk);
      kill <= 1'b0;
      @(posedge clk);
    end

    if (test == "banded") begin
      longint unsigned start;
      longint unsigned cycles;
      int unsigned rows;
      if (!$value$plusargs("rows=%d", rows)) rows = 256;
      clear_workload();
      start_command("fp32", 1'b0);
      build_banded(rows);
      pulse_start();
      start = cycle;
      product_count = 0;
      first_product = 0;
      run_to_end(2000000, ok);
      cycles = cycle - start;
      $display(
          "gemm_feed_tb: %0d products in %0d cycles, units %0.1f%% busy (%0.1f%% from first to last product)",
          product_count, cycles, 100.0 * product_count / (NumUnits * cycles),
          100.0 * product_count / (NumUnits * (last_product - first_product + 1)));
      if (product_count < (70 * NumUnits * cycles) / 100) begin
        fail("block units below 70% busy");
      end
    end else begin
      int unsigned commands;
      if (!$value$plusargs("commands=%d", commands)) commands = 2;
      for (int unsigned c = 0; c < commands; c++) begin
        clear_workload();
        start_command(dtype_name, test == "symbolic");
        if (test == "spmm") begin
          build_spmm(windows);
        end else begin
          build_random(windows, (test == "fifo") ? 100 : 25, (test == "fifo") ? 1 : 32);
        end
        pulse_start();
        run_to_end(400000, ok);
        driving <= 1'b0;
        repeat (2) @(posedge clk);
        if (!ok) break;
        $display("gemm_feed_tb: command %0d done at cycle %0d, %0d products", c, cycle,
                 product_count);
      end
    end

    repeat (5) @(posedge clk);
    if (start_count > 0) begin
      $display("gemm_feed_tb: first job %0d cycles after the window start on average, %0d at most",
               start_gap_sum / start_count, start_gap_max);
    end
    $display(
        "gemm_feed_tb: ring full %0d cycles, bank conflicts %0d, empty jobs held %0d cycles, %0d wrapped beats",
        ring_full_cycles, bank_conflicts, empty_jobs_held, wrap_writes);
    if (errors == 0) begin
      $display("gemm_feed_tb: PASS");
    end else begin
      $display("gemm_feed_tb: FAIL with %0d errors", errors);
    end
    $finish;
  end

endmodule
