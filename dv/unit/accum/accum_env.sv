module accum_env #(
    parameter irz_pkg::irz_cfg_t Cfg = irz_pkg::IrzDefaultCfg
) (
    input logic clk,
    input logic run
);

  import irz_pkg::*;

  localparam int NumUnits = Cfg.NumUnits;
  localparam int HalfSlots = Cfg.AccumBlocks / 2;
  localparam int SlotLog = $clog2(HalfSlots);
  localparam int MaxRows = Cfg.MaxWindowRows;
  localparam int Ring = 64;

  typedef logic [AccBlockW-1:0] block_t;

  typedef struct {
    irz_blk_tag_t tag;
    block_t value;
    int gap;
  } product_t;

  typedef struct {
    bit valid;
    bit check;
    irz_blk_tag_t tag;
    block_t wanted;
    block_t value;
  } pending_t;

  // dut ports
  logic rst_n;
  logic cmd_start;
  irz_cmd_t cmd;
  logic kill;
  logic idle;
  logic wctl_valid;
  logic wctl_ready;
  irz_gemm_wctl_t wctl;
  logic [NumUnits-1:0] req_valid;
  logic [NumUnits-1:0] req_ready;
  irz_blk_tag_t req_tag[NumUnits];
  logic [AccBlockW-1:0] acc_sum[NumUnits];
  logic [NumUnits-1:0] res_valid;
  irz_blk_sum_t res[NumUnits];
  logic cblk_valid;
  logic cblk_ready;
  irz_gemm_cblk_t cblk;

  irz_accum #(
      .Cfg(Cfg)
  ) u_dut (
      .clk_i          (clk),
      .rst_ni         (rst_n),
      .cmd_start_i    (cmd_start),
      .cmd_i          (cmd),
      .kill_i         (kill),
      .idle_o         (idle),
      .wctl_valid_i   (wctl_valid),
      .wctl_ready_o   (wctl_ready),
      .wctl_i         (wctl),
      .acc_req_valid_i(req_valid),
      .acc_req_ready_o(req_ready),
      .acc_req_tag_i  (req_tag),
      .acc_sum_o      (acc_sum),
      .acc_res_valid_i(res_valid),
      .acc_res_i      (res),
      .cblk_valid_o   (cblk_valid),
      .cblk_ready_i   (cblk_ready),
      .cblk_o         (cblk)
  );

  // test state
  string test;
  int errors;
  int model_errors;
  int sink_errors;
  int ready_pct;
  int max_gap;
  bit fp64;
  bit int8;
  bit symbolic;
  bit spmm;
  bit killed;
  // the kill as the neighbouring units see it, through their own boundary registers
  logic source_kill;
  int sum_delay;
  int latency;
  longint cycle = 0;

  product_t queue[NumUnits][$];
  pending_t pend[NumUnits][Ring];
  pending_t res_ring[NumUnits][Ring];
  int gap_left[NumUnits];
  int blocked[NumUnits];
  block_t run_ref[2][int];
  irz_gemm_cblk_t expect_q[$];

  // measurements
  longint accepts[NumUnits];
  longint last_accept[NumUnits];
  int distance_seen[NumUnits][$];
  longint first_cblk;
  longint last_cblk;
  longint cblk_count;
  longint overlap_cycles;
  longint results_in_kill;
  int dropped = 0;
  longint kills_in_window;

  function automatic block_t add_block(block_t a, block_t b);
    block_t r;
    if (fp64) begin
      for (int e = 0; e < 16; e++) r[e*64+:64] = a[e*64+:64] + b[e*64+:64];
    end else begin
      r = '0;
      for (int e = 0; e < 16; e++) r[e*32+:32] = a[e*32+:32] + b[e*32+:32];
    end
    return r;
  endfunction

  function automatic int key_of(irz_blk_tag_t tag);
    return int'(tag.row) * 4096 + int'(tag.col);
  endfunction

  function automatic int half_blocks();
    return fp64 ? HalfSlots / 2 : HalfSlots;
  endfunction

  function automatic int wlog_of(int rows);
    int w;
    w = 0;
    while ((1 << w) < rows) w++;
    return w;
  endfunction

  always @(posedge clk) begin
    source_kill <= kill;
  end

  // block array and block unit model
  always @(posedge clk) begin
    if (!run || !rst_n) begin
      req_valid <= '0;
      res_valid <= '0;
      for (int u = 0; u < NumUnits; u++) begin
        gap_left[u] = 0;
        blocked[u]  = 0;
        for (int r = 0; r < Ring; r++) begin
          pend[u][r].valid = 1'b0;
          res_ring[u][r].valid = 1'b0;
        end
      end
    end else begin
      int slot_now;
      slot_now = int'(cycle % Ring);
      if (cblk_valid && cblk_ready && !killed) begin
        for (int u = 0; u < NumUnits; u++) begin
          if (req_valid[u] && req_ready[u]) begin
            overlap_cycles++;
            break;
          end
        end
      end
      for (int u = 0; u < NumUnits; u++) begin
        // handshake closes a product
        if (req_valid[u] && req_ready[u]) begin
          product_t p;
          pending_t pe;
          int key;
          p = queue[u].pop_front();
          key = key_of(p.tag);
          pe.valid = 1'b1;
          pe.check = !killed;
          pe.tag = p.tag;
          pe.value = p.value;
          pe.wanted = run_ref[p.tag.half].exists(key) ? run_ref[p.tag.half][key] : '0;
          run_ref[p.tag.half][key] = add_block(pe.wanted, p.value);
          pend[u][(slot_now+sum_delay)%Ring] = pe;
          if (p.tag != req_tag[u]) begin
            $error("tb: unit %0d tag moved while waiting", u);
            model_errors++;
          end
          distance_seen[u].push_back(int'(cycle - last_accept[u]));
          last_accept[u] = cycle;
          accepts[u]++;
          blocked[u]  = fp64 ? 3 : 0;
          gap_left[u] = (queue[u].size() != 0) ? queue[u][0].gap : 0;
        end

        // sum sampled sum_delay cycles after the handshake
        if (pend[u][slot_now].valid) begin
          pending_t pe;
          pe = pend[u][slot_now];
          pend[u][slot_now].valid = 1'b0;
          if (pe.check && !killed && acc_sum[u] !== pe.wanted) begin
            $error("tb: unit %0d row %0d col %0d half %0d: sum %h expected %h", u, pe.tag.row,
                   pe.tag.col, pe.tag.half, acc_sum[u][63:0], pe.wanted[63:0]);
            model_errors++;
          end
          pe.value = add_block(acc_sum[u], pe.value);
          res_ring[u][(slot_now+latency-sum_delay-1)%Ring] = pe;
        end

        // result in the cycle latency after the handshake
        if (res_ring[u][slot_now].valid) begin
          irz_blk_sum_t out;
          out.sum = res_ring[u][slot_now].value;
          out.tag = res_ring[u][slot_now].tag;
          res_valid[u] <= 1'b1;
          res[u] <= out;
          res_ring[u][slot_now].valid = 1'b0;
        end else begin
          res_valid[u] <= 1'b0;
          res[u] <= 'x;
        end

        // next product, after its gap and the fp64 issue spacing
        if (!(req_valid[u] && !req_ready[u])) begin
          if (blocked[u] > 0 || gap_left[u] > 0 || queue[u].size() == 0 || source_kill) begin
            req_valid[u] <= 1'b0;
            if (blocked[u] > 0) blocked[u]--;
            if (gap_left[u] > 0 && queue[u].size() != 0) gap_left[u]--;
          end else begin
            req_valid[u] <= 1'b1;
            req_tag[u]   <= queue[u][0].tag;
          end
        end
        if (source_kill) begin
          req_valid[u] <= 1'b0;
        end
      end
    end
  end

  // c block sink
  always @(posedge clk) begin
    if (!run || !rst_n) begin
      cblk_ready <= 1'b0;
    end else begin
      if (cblk_valid && cblk_ready && !killed) begin
        if (expect_q.size() == 0) begin
          $error("tb: unexpected record row %0d col %0d", cblk.row, cblk.col);
          sink_errors++;
        end else begin
          irz_gemm_cblk_t e;
          block_t got;
          block_t want;
          e = expect_q.pop_front();
          got = cblk.sum;
          want = e.sum;
          if (cblk !== e) begin
            $error(
                "tb: record row %0d col %0d block %0b end %0b, expected row %0d col %0d block %0b end %0b sum %h/%h",
                cblk.row, cblk.col, cblk.block, cblk.row_end, e.row, e.col, e.block, e.row_end,
                got[63:0], want[63:0]);
            sink_errors++;
          end
        end
        if (cblk_count == 0) first_cblk = cycle;
        last_cblk = cycle;
        cblk_count++;
      end
      cblk_ready <= ($urandom_range(99) < ready_pct);
    end
  end

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (run && kill) results_in_kill <= results_in_kill + longint'($countones(res_valid));
  end

  // event trace
  bit trace;

  initial trace = $test$plusargs("trace");

  always @(posedge clk) begin
    if (trace && run) begin
      if (wctl_valid && wctl_ready) begin
        $display("%0d: wctl finish %0b half %0d rows %0d products %0d", cycle, wctl.finish,
                 wctl.win.half, wctl.win.rows, wctl.products);
      end
      if (u_dut.drain_start) $display("%0d: drain start half %0d", cycle, u_dut.drain_turn_q);
      if (u_dut.drain_done) $display("%0d: drain done half %0d", cycle, u_dut.drain_half_q);
    end
  end

  // in-range and zero rules of the drain
  function automatic bit block_dropped(block_t b, int row, int col);
    bit any;
    any = 1'b0;
    for (int i = 0; i < 4; i++) begin
      for (int c = 0; c < 4; c++) begin
        if (4 * row + i < int'(cmd.desc.m) && 4 * col + c < int'(cmd.desc.n)) begin
          if (fp64) any |= (b[(4*i+c)*64+:63] != 0);
          else if (int8) any |= (b[(4*i+c)*32+:32] != 0);
          else any |= (b[(4*i+c)*32+:31] != 0);
        end
      end
    end
    return !any;
  endfunction

  // spmm drains every panel column below nb, written or not
  function automatic int panel_count(irz_gemm_win_t win, int plog);
    int count;
    count = 1 << plog;
    if (int'(cmd.nb) - int'(win.col_base) < count) count = int'(cmd.nb) - int'(win.col_base);
    return count;
  endfunction

  // expected drain of one window from its own products
  task automatic expect_window(irz_gemm_win_t win, product_t prods[$]);
    block_t total[int];
    int plog;
    plog = SlotLog - (fp64 ? 1 : 0) - int'(win.wlog);
    foreach (prods[i]) begin
      int key;
      key = key_of(prods[i].tag);
      total[key] = add_block(total.exists(key) ? total[key] : '0, prods[i].value);
    end
    for (int r = 0; r < int'(win.rows) && spmm; r++) begin
      for (int c = 0; c < panel_count(win, plog); c++) begin
        irz_gemm_cblk_t e;
        int key;
        key = r * 4096 + c;
        e.row = BlkDimW'(int'(win.row0) + r);
        e.col = BlkDimW'(int'(win.col_base) + c);
        e.sum = total.exists(key) ? total[key] : '0;
        e.block = 1'b1;
        e.row_end = 1'b0;
        expect_q.push_back(e);
      end
      if (win.last_panel) begin
        irz_gemm_cblk_t e;
        e = '0;
        e.row = BlkDimW'(int'(win.row0) + r);
        e.row_end = 1'b1;
        expect_q.push_back(e);
      end
    end
    for (int r = 0; r < int'(win.rows) && !spmm; r++) begin
      for (int c = 0; c < (1 << plog); c++) begin
        int key;
        key = r * 4096 + c;
        if (total.exists(key)) begin
          irz_gemm_cblk_t e;
          e.row = BlkDimW'(int'(win.row0) + r);
          e.col = BlkDimW'(int'(win.col_base) + c);
          e.sum = symbolic ? '0 : total[key];
          e.block = 1'b1;
          e.row_end = 1'b0;
          if (symbolic || !block_dropped(total[key], int'(e.row), int'(e.col))) begin
            expect_q.push_back(e);
          end else begin
            dropped++;
          end
        end
      end
      if (win.last_panel) begin
        irz_gemm_cblk_t e;
        e = '0;
        e.row = BlkDimW'(int'(win.row0) + r);
        e.row_end = 1'b1;
        expect_q.push_back(e);
      end
    end
  endtask

  task automatic send_wctl(bit finish, irz_gemm_win_t win, longint products);
    if (killed) return;
    if (trace) $display("%0d: send wctl finish %0b half %0d", cycle, finish, win.half);
    wctl_valid <= 1'b1;
    wctl.finish <= finish;
    wctl.win <= win;
    wctl.products <= WinProductW'(products);
    @(posedge clk);
    while (!(wctl_valid && wctl_ready) && !killed) @(posedge clk);
  endtask

  // valid stays up between back-to-back requests, so it is lowered only when the stream pauses
  task automatic pause_wctl();
    wctl_valid <= 1'b0;
  endtask

  // one window: start, products into the unit queues, finish
  int next_half;

  task automatic run_window(irz_gemm_win_t win, product_t prods[$]);
    win.half = 1'(next_half);
    next_half ^= 1;
    foreach (prods[i]) prods[i].tag.half = win.half;
    expect_window(win, prods);
    send_wctl(1'b0, win, 0);
    if (killed) return;
    run_ref[win.half].delete();
    foreach (prods[i]) begin
      int u;
      u = int'(prods[i].tag.col) % NumUnits;
      if (queue[u].size() == 0) gap_left[u] = prods[i].gap;
      queue[u].push_back(prods[i]);
    end
    send_wctl(1'b1, win, prods.size());
  endtask

  function automatic block_t random_value();
    block_t v;
    v = '0;
    for (int e = 0; e < 16; e++) begin
      if (fp64) v[e*64+:64] = {$urandom(), $urandom()};
      else v[e*32+:32] = $urandom();
    end
    return v;
  endfunction

  function automatic irz_gemm_win_t make_window(int row0, int rows, int col_base, bit last_panel);
    irz_gemm_win_t w;
    w = '0;
    w.row0 = BlkDimW'(row0);
    w.rows = WinRowsW'(rows);
    w.wlog = WinLogW'(wlog_of(rows));
    w.col_base = BlkDimW'(col_base);
    w.first_panel = 1'b1;
    w.last_panel = last_panel;
    return w;
  endfunction

  function automatic product_t make_product(int row, int col, int gap);
    product_t p;
    p.tag.half = 1'b0;
    p.tag.row = BlkRowTagW'(row);
    p.tag.col = BlkColTagW'(col);
    p.value = random_value();
    p.gap = gap;
    return p;
  endfunction

  task automatic start_command(int dtype, int opcode, int m, int n);
    cmd = '0;
    cmd.desc.dtype = 4'(dtype);
    cmd.desc.opcode = 8'(opcode);
    cmd.desc.m = 32'(m);
    cmd.desc.n = 32'(n);
    cmd.mb = blocks_of(32'(m));
    cmd.nb = blocks_of(32'(n));
    fp64 = (dtype == 0);
    int8 = (dtype == 3);
    symbolic = (opcode == 4);
    spmm = (opcode == 2);
    sum_delay = fp64 ? Fp64MulStages : Fp32MulStages;
    latency = fp64 ? 22 : 14;
    next_half = 0;
    while (!idle) @(posedge clk);
    cmd_start <= 1'b1;
    @(posedge clk);
    cmd_start <= 1'b0;
    @(posedge clk);
  endtask

  task automatic wait_drained(longint limit);
    longint start;
    pause_wctl();
    start = cycle;
    while (expect_q.size() != 0 || !idle) begin
      @(posedge clk);
      if (cycle - start > limit) begin
        $error("tb: no progress, %0d records outstanding, idle %0b", expect_q.size(), idle);
        errors++;
        return;
      end
    end
  endtask

  // random window of a few slots
  task automatic random_window(int row0, int slots, int products, int gap_max);
    irz_gemm_win_t w;
    product_t prods[$];
    int rows;
    int plog;
    int cols[$];
    int rws[$];
    rows = 1 + $urandom_range(MaxRows - 1);
    w = make_window(row0, rows, 8 * $urandom_range(64), 1'b1);
    plog = SlotLog - (fp64 ? 1 : 0) - int'(w.wlog);
    for (int s = 0; s < slots; s++) begin
      rws.push_back($urandom_range(rows - 1));
      cols.push_back($urandom_range((1 << plog) - 1));
    end
    for (int i = 0; i < products; i++) begin
      int s;
      s = $urandom_range(slots - 1);
      prods.push_back(make_product(rws[s], cols[s], $urandom_range(gap_max)));
    end
    run_window(w, prods);
  endtask

  // every distance between two updates of one slot
  task automatic test_distance();
    int limit;
    limit = latency + 2;
    for (int d = 1; d <= limit; d++) begin
      irz_gemm_win_t w;
      product_t prods[$];
      w = make_window(d, 1, 0, 1'b1);
      for (int u = 0; u < NumUnits; u++) begin
        for (int i = 0; i < 4; i++) prods.push_back(make_product(0, 8 + u, (i == 0) ? 0 : d - 1));
      end
      for (int u = 0; u < NumUnits; u++) distance_seen[u].delete();
      run_window(w, prods);
      wait_drained(2000);
      for (int u = 0; u < NumUnits; u++) begin
        int want;
        want = (d > (fp64 ? 20 : 13)) ? d : (fp64 ? 20 : 13);
        for (int i = 1; i < distance_seen[u].size(); i++) begin
          if (distance_seen[u][i] != want) begin
            $error("tb: distance %0d unit %0d: updates %0d cycles apart, expected %0d", d, u,
                   distance_seen[u][i], want);
            errors++;
          end
        end
      end
      $display("accum_tb: distance %0d cycles, updates %0d apart", d,
               (distance_seen[0].size() > 1) ? distance_seen[0][1] : 0);
    end
  endtask

  // corners and a random fill of every window size
  task automatic test_wmap();
    for (int rows = 1; rows <= MaxRows; rows++) begin
      irz_gemm_win_t w;
      product_t prods[$];
      int p;
      w = make_window(100 + rows * 40, rows, 8 * $urandom_range(100), 1'b1);
      p = 1 << (SlotLog - (fp64 ? 1 : 0) - int'(w.wlog));
      for (int r = 0; r < rows; r++) begin
        for (int c = 0; c < 4; c++) begin
          prods.push_back(make_product(r, c, 0));
          prods.push_back(make_product(r, p - 4 + c, 0));
        end
        prods.push_back(make_product(r, $urandom_range(p - 1), $urandom_range(3)));
      end
      run_window(w, prods);
    end
    wait_drained(200000);
  endtask

  // blocks that cancel, become -0 or hold only padding
  task automatic test_zero();
    irz_gemm_win_t w;
    product_t prods[$];
    product_t p;
    int mb;
    int nb;
    mb = (int'(cmd.desc.m) + 3) / 4;
    nb = (int'(cmd.desc.n) + 3) / 4;
    w  = make_window(mb - 2, 2, 8 * ((nb - 12) / 8), 1'b1);
    // cancel to zero in two products
    p  = make_product(0, 1, 0);
    prods.push_back(p);
    for (int e = 0; e < 16; e++) begin
      if (fp64) p.value[e*64+:64] = -prods[0].value[e*64+:64];
      else p.value[e*32+:32] = -prods[0].value[e*32+:32];
    end
    prods.push_back(p);
    // negative zero everywhere
    p = make_product(0, 2, 0);
    p.value = '0;
    for (int e = 0; e < 16; e++) begin
      if (fp64) p.value[e*64+63] = 1'b1;
      else p.value[e*32+31] = 1'b1;
    end
    prods.push_back(p);
    // padding rows and columns only, in the last block row and column
    p = make_product(1, nb - 1 - int'(w.col_base), 0);
    p.value = '0;
    for (int i = 0; i < 4; i++) begin
      for (int c = 0; c < 4; c++) begin
        bit pad;
        pad = (4 * (mb - 1) + i >= int'(cmd.desc.m)) || (4 * (nb - 1) + c >= int'(cmd.desc.n));
        if (pad) begin
          if (fp64) p.value[(4*i+c)*64+:64] = 64'h3ff0000000000000;
          else p.value[(4*i+c)*32+:32] = 32'h3f800000;
        end
      end
    end
    prods.push_back(p);
    // one in-range element left
    p = make_product(1, nb - 2 - int'(w.col_base), 0);
    p.value = '0;
    if (fp64) p.value[63:0] = 64'h1;
    else p.value[31:0] = 32'h1;
    prods.push_back(p);
    // zero products on an untouched slot
    p = make_product(1, 3, 0);
    p.value = '0;
    prods.push_back(p);
    run_window(w, prods);
    wait_drained(10000);
    $display("accum_tb: %0d of %0d blocks dropped", dropped, prods.size() - 1);
    if (dropped != (int8 ? 3 : 4)) begin
      $error("tb: wrong number of dropped blocks");
      errors++;
    end
  endtask

  // full-rate stream over distinct slots, then a full drain
  task automatic test_rate();
    irz_gemm_win_t w;
    product_t prods[$];
    longint start;
    longint base[NumUnits];
    int blocks;
    real rate;
    w = make_window(0, 1, 0, 1'b1);
    blocks = half_blocks();
    for (int i = 0; i < blocks; i++) prods.push_back(make_product(0, i, 0));
    for (int i = 0; i < blocks; i++) prods.push_back(make_product(0, i, 0));
    for (int u = 0; u < NumUnits; u++) base[u] = accepts[u];
    cblk_count = 0;
    start = cycle;
    run_window(w, prods);
    wait_drained(100000);
    for (int u = 0; u < NumUnits; u++) begin
      rate = real'(accepts[u] - base[u]) / real'(last_accept[u] - start);
      $display("accum_tb: unit %0d accepted %0d products in %0d cycles (%0.3f per cycle)", u,
               accepts[u] - base[u], last_accept[u] - start, rate);
      if (!fp64 && rate < 0.95) begin
        $error("tb: unit %0d below one product per cycle", u);
        errors++;
      end
    end
    rate = real'(cblk_count) / real'(last_cblk - first_cblk + 1);
    $display("accum_tb: drain %0d records in %0d cycles (%0.3f per cycle)", cblk_count,
             last_cblk - first_cblk + 1, rate);
    if (rate < 0.95) begin
      $error("tb: drain below one block per cycle");
      errors++;
    end

    // one written slot in every 64, so each block comes from its own flag word
    prods.delete();
    for (int i = 0; i < blocks / 64; i++) prods.push_back(make_product(0, 64 * i + (i % 61), 0));
    cblk_count = 0;
    run_window(make_window(1, 1, 0, 1'b1), prods);
    wait_drained(100000);
    rate = real'(cblk_count) / real'(last_cblk - first_cblk + 1);
    $display("accum_tb: sparse drain %0d records in %0d cycles (%0.3f per cycle)", cblk_count,
             last_cblk - first_cblk + 1, rate);
    if (rate < 0.95) begin
      $error("tb: sparse drain below one block per cycle");
      errors++;
    end
  endtask

  // every pass of one spmm row, products on random columns of each pass
  task automatic spmm_row(int row, int rows, int products, int gap_max);
    int p;
    int passes;
    p = half_blocks() >> wlog_of(rows);
    passes = (int'(cmd.nb) + p - 1) / p;
    for (int pass = 0; pass < passes && !killed; pass++) begin
      irz_gemm_win_t w;
      product_t prods[$];
      int count;
      w = make_window(row, rows, pass * p, pass == passes - 1);
      w.first_panel = (pass == 0);
      count = panel_count(w, SlotLog - (fp64 ? 1 : 0) - int'(w.wlog));
      for (int i = 0; i < products; i++) begin
        prods.push_back(make_product($urandom_range(rows - 1), $urandom_range(count - 1),
                                     $urandom_range(gap_max)));
      end
      run_window(w, prods);
    end
  endtask

  task automatic test_spmm(int windows);
    for (int i = 0; i < windows; i++) begin
      int rows;
      rows = (i % 4 == 3) ? 1 + $urandom_range(3) : 1;
      spmm_row(i * 4, rows, (i % 5 == 2) ? 0 : $urandom_range(60), max_gap);
    end
    wait_drained(400000);
  endtask

  // one full panel with a written slot in every seventh column
  task automatic test_spmm_rate();
    irz_gemm_win_t w;
    product_t prods[$];
    real rate;
    w = make_window(0, 1, 0, 1'b1);
    for (int c = 0; c < int'(cmd.nb); c += 7) prods.push_back(make_product(0, c, 0));
    cblk_count = 0;
    run_window(w, prods);
    wait_drained(100000);
    rate = real'(cblk_count) / real'(last_cblk - first_cblk + 1);
    $display("accum_tb: spmm drain %0d records in %0d cycles (%0.3f per cycle)", cblk_count,
             last_cblk - first_cblk + 1, rate);
    if (rate < 0.95) begin
      $error("tb: spmm drain below one block per cycle");
      errors++;
    end
  endtask

  // kill with results still in the units
  task automatic test_kill(int windows);
    for (int k = 0; k < 3; k++) begin
      int wait_cycles;
      bit feeding;
      feeding = 1'b1;
      fork
        begin
          for (int i = 0; i < windows && !killed; i++) begin
            if (spmm) spmm_row(i, 1, 40, 2);
            else random_window(i * 32, 6, 40, 2);
          end
          pause_wctl();
          feeding = 1'b0;
        end
      join_none
      wait_cycles = 20 + $urandom_range(200);
      repeat (wait_cycles) @(posedge clk);
      if (!idle) kills_in_window++;
      kill <= 1'b1;
      @(posedge clk);
      killed = 1'b1;
      @(posedge clk);
      while (feeding) @(posedge clk);
      wctl_valid <= 1'b0;
      for (int u = 0; u < NumUnits; u++) queue[u].delete();
      expect_q.delete();
      while (!idle) @(posedge clk);
      repeat ($urandom_range(3)) @(posedge clk);
      kill <= 1'b0;
      @(posedge clk);
      killed = 1'b0;
      if (spmm) begin
        start_command(int8 ? 3 : (fp64 ? 0 : 1), 2, int'(cmd.desc.m), int'(cmd.desc.n));
        for (int i = 0; i < 3; i++) spmm_row(i, 1, 30, 3);
      end else begin
        start_command(int8 ? 3 : (fp64 ? 0 : 1), 3, 1 << 20, 1 << 20);
        for (int i = 0; i < 3; i++) random_window(i * 32, 4, 30, 3);
      end
      wait_drained(50000);
    end
    $display("accum_tb: %0d of 3 kills inside a window, %0d results arrived under kill",
             kills_in_window, results_in_kill);
    if (results_in_kill == 0) begin
      $error("tb: no kill met a result in flight");
      errors++;
    end
  endtask

  // reset in mid-traffic, then a command in the first cycle out of reset
  task automatic test_reset(int windows);
    for (int k = 0; k < 3; k++) begin
      bit feeding;
      feeding = 1'b1;
      fork
        begin
          for (int i = 0; i < windows && !killed; i++) random_window(i * 32, 6, 40, 2);
          pause_wctl();
          feeding = 1'b0;
        end
      join_none
      repeat (20 + $urandom_range(300)) @(posedge clk);
      rst_n <= 1'b0;
      killed = 1'b1;
      @(posedge clk);
      while (feeding) @(posedge clk);
      wctl_valid <= 1'b0;
      for (int u = 0; u < NumUnits; u++) queue[u].delete();
      expect_q.delete();
      // the unit's reset stage holds it for UnitResetStages cycles after rst_n rises
      for (int step = 0; step < 3 + int'(UnitResetStages); step++) begin
        if (step == 3) rst_n <= 1'b1;
        @(posedge clk);
        if (req_ready != '0 || wctl_ready || cblk_valid) begin
          $error("tb: a valid or ready output is high in reset");
          errors++;
        end
      end
      killed = 1'b0;
      cmd = '0;
      cmd.desc.dtype = int8 ? 4'd3 : (fp64 ? 4'd0 : 4'd1);
      cmd.desc.opcode = 8'd3;
      cmd.desc.m = 32'(1 << 20);
      cmd.desc.n = 32'(1 << 20);
      cmd.mb = blocks_of(cmd.desc.m);
      cmd.nb = blocks_of(cmd.desc.n);
      cmd_start <= 1'b1;
      next_half = 0;
      @(posedge clk);
      cmd_start <= 1'b0;
      for (int i = 0; i < 3; i++) random_window(i * 32, 4, 30, 3);
      wait_drained(50000);
    end
  endtask

  initial begin
    int seed;
    int windows;
    string dtype_name;
    int dtype;
    int m;
    int n;
    errors = 0;
    model_errors = 0;
    sink_errors = 0;
    rst_n = 1'b0;
    cmd_start = 1'b0;
    kill = 1'b0;
    killed = 1'b0;
    wctl_valid = 1'b0;
    wctl = '0;
    cmd = '0;
    overlap_cycles = 0;
    results_in_kill = 0;
    kills_in_window = 0;
    cblk_count = 0;
    for (int u = 0; u < NumUnits; u++) begin
      accepts[u] = 0;
      last_accept[u] = 0;
      req_tag[u] = '0;
    end
    wait (run);
    if (!$value$plusargs("test=%s", test)) test = "random";
    if (!$value$plusargs("ready=%d", ready_pct)) ready_pct = 100;
    if (!$value$plusargs("gap=%d", max_gap)) max_gap = 3;
    if (!$value$plusargs("windows=%d", windows)) windows = 20;
    if (!$value$plusargs("dtype=%s", dtype_name)) dtype_name = "int8";
    dtype = (dtype_name == "fp64") ? 0 : (dtype_name == "fp32") ? 1 : (dtype_name == "bf16") ? 2 : 3;
    m = 1 << 20;
    n = 1 << 20;
    if (test == "zero") begin
      m = 4 * 50 - 1;
      n = 4 * 40 - 2;
    end
    if ($test$plusargs("spmm")) begin
      int p;
      int narrow;
      p = (dtype == 0) ? HalfSlots / 2 : HalfSlots;
      if (!$value$plusargs("narrow=%d", narrow)) narrow = 0;
      m = 4 * 40 - 1;
      n = (narrow != 0) ? narrow : ((test == "spmm_rate") ? 4 * p : 4 * (p + p / 2 + 3) - 1);
    end
    repeat (3) @(posedge clk);
    rst_n <= 1'b1;
    repeat (UnitResetStages) @(posedge clk);
    start_command(dtype, (test == "symbolic") ? 4 : ($test$plusargs("spmm") ? 2 : 3), m, n);
    case (test)
      "spmm": test_spmm(windows);
      "spmm_rate": test_spmm_rate();
      "distance": test_distance();
      "wmap": test_wmap();
      "zero": test_zero();
      "rate": test_rate();
      "kill": test_kill(windows);
      "reset": test_reset(windows);
      default: begin
        for (int i = 0; i < windows; i++) begin
          // an empty window on the other half brings the next start while results are in flight
          if (test == "reuse" && i % 2 == 1) begin
            product_t none[$];
            run_window(make_window(i * 32, 1 + $urandom_range(MaxRows - 1), 0, 1'b1), none);
          end else begin
            random_window(i * 32, 1 + $urandom_range(15), 20 + $urandom_range(100), max_gap);
          end
        end
        wait_drained(200000);
        $display("accum_tb: %0d cycles with a drained record and a product accepted together",
                 overlap_cycles);
        if (test == "overlap" && overlap_cycles == 0) begin
          $error("tb: no drain overlapped a computing window");
          errors++;
        end
      end
    endcase
    repeat (10) @(posedge clk);
    errors += model_errors + sink_errors;
    if (errors == 0 && expect_q.size() == 0) begin
      $display("accum_tb: %s PASS", test);
    end else begin
      $display("accum_tb: %s FAIL, %0d errors", test, errors);
    end
    $finish;
  end

endmodule
