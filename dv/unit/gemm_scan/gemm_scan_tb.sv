module gemm_scan_tb;

  import irz_pkg::*;
  import gemm_scan_tb_pkg::*;

  localparam irz_cfg_t Cfg = IrzDefaultCfg;
  localparam longint unsigned ARowptr = 64'h0000_0001_0000_0000;
  localparam longint unsigned AColidx = 64'h0000_0002_0000_0004;
  localparam longint unsigned BRowptr = 64'h0000_0003_0000_0008;
  localparam longint unsigned BColidx = 64'h0000_0004_0000_0000;

  logic           clk;
  logic           rst_n;
  logic           cmd_start;
  irz_cmd_t       cmd;
  logic           kill;
  logic           idle;
  logic           err_valid;
  irz_err_t       err;
  logic           plan_valid;
  logic           plan_ready;
  logic           plan_ready_dut;
  irz_gemm_plan_t plan;
  logic           use_fetch;
  logic           scan_idle;
  logic           scan_err_valid;
  irz_err_t       scan_err;
  logic           scan_plan_valid;
  irz_gemm_plan_t scan_plan;
  logic           fetch_idle;
  logic           fetch_err_valid;
  irz_err_t       fetch_err;
  int unsigned    fetch_windows;
  int unsigned    fetch_members;
  int unsigned    latency;
  int unsigned    jitter;
  int unsigned    stall_pct;
  int unsigned    plan_stall_pct;
  int unsigned    row_reads;
  int unsigned    idx_reads;
  int unsigned    btab_reads;

  logic row_req_valid, row_req_ready, row_rsp_valid, row_rsp_ready;
  logic idx_req_valid, idx_req_ready, idx_rsp_valid, idx_rsp_ready;
  logic btab_req_valid, btab_req_ready, btab_rsp_valid, btab_rsp_ready;
  irz_rd_req_t row_req, idx_req, btab_req;
  irz_rd_rsp_t row_rsp, idx_rsp, btab_rsp;

  // matrices
  int unsigned mb, kb, nb;
  longint unsigned a_ptr   [];
  int unsigned     a_idx   [$ ];
  longint unsigned b_ptr   [];
  int unsigned     b_idx   [$ ];
  irz_dtype_e      dtype;
  irz_opcode_e     opcode;

  irz_gemm_plan_t  expected[$ ];
  int unsigned     windows;
  int unsigned     entries;
  int unsigned     errors;
  int unsigned     pass_bases[$];
  logic            pass_valid;
  logic            pass_ready;
  logic [BlkDimW-1:0] pass_base;
  irz_gemm_win_t   pass_win;

  initial clk = 1'b0;
  always #5 clk = !clk;

  irz_gemm_scan #(
      .Cfg(Cfg)
  ) dut (
      .clk_i              (clk),
      .rst_ni             (rst_n),
      .cmd_start_i        (cmd_start && !use_fetch),
      .cmd_i              (cmd),
      .kill_i             (kill),
      .idle_o             (scan_idle),
      .err_valid_o        (scan_err_valid),
      .err_o              (scan_err),
      .row_rd_req_valid_o (row_req_valid),
      .row_rd_req_ready_i (row_req_ready),
      .row_rd_req_o       (row_req),
      .row_rd_rsp_valid_i (row_rsp_valid),
      .row_rd_rsp_ready_o (row_rsp_ready),
      .row_rd_rsp_i       (row_rsp),
      .idx_rd_req_valid_o (idx_req_valid),
      .idx_rd_req_ready_i (idx_req_ready),
      .idx_rd_req_o       (idx_req),
      .idx_rd_rsp_valid_i (idx_rsp_valid),
      .idx_rd_rsp_ready_o (idx_rsp_ready),
      .idx_rd_rsp_i       (idx_rsp),
      .btab_rd_req_valid_o(btab_req_valid),
      .btab_rd_req_ready_i(btab_req_ready),
      .btab_rd_req_o      (btab_req),
      .btab_rd_rsp_valid_i(btab_rsp_valid),
      .btab_rd_rsp_ready_o(btab_rsp_ready),
      .btab_rd_rsp_i      (btab_rsp),
      .plan_valid_o       (scan_plan_valid),
      .plan_ready_i       (plan_ready),
      .plan_o             (scan_plan),
      .pass_valid_i       (pass_valid),
      .pass_ready_o       (pass_ready),
      .pass_base_i        (pass_base)
  );

  // the k-merge's next-pass report, played from the reference when the scan runs alone
  always @(posedge clk) begin
    if (!rst_n || kill || cmd_start) begin
      pass_valid <= 1'b0;
    end else begin
      if (pass_valid && pass_ready) pass_valid <= 1'b0;
      if (!use_fetch && scan_plan_valid && plan_ready) begin
        if (scan_plan.kind == PlanWinStart) pass_win = scan_plan.win;
        if (scan_plan.kind == PlanWinEnd && !pass_win.last_panel) begin
          pass_valid <= 1'b1;
          pass_base  <= BlkDimW'(pass_bases.pop_front());
        end
      end
    end
  end

  gemm_scan_tb_rd #(
      .Quota(4)
  ) u_row_mem (
      .clk_i      (clk),
      .rst_ni     (rst_n),
      .kill_i     (kill),
      .latency_i  (latency),
      .jitter_i   (jitter),
      .stall_pct_i(stall_pct),
      .req_valid_i(row_req_valid),
      .req_ready_o(row_req_ready),
      .req_i      (row_req),
      .rsp_valid_o(row_rsp_valid),
      .rsp_ready_i(row_rsp_ready),
      .rsp_o      (row_rsp),
      .reads_o    (row_reads)
  );

  gemm_scan_tb_rd #(
      .Quota(8)
  ) u_idx_mem (
      .clk_i      (clk),
      .rst_ni     (rst_n),
      .kill_i     (kill),
      .latency_i  (latency),
      .jitter_i   (jitter),
      .stall_pct_i(stall_pct),
      .req_valid_i(idx_req_valid),
      .req_ready_o(idx_req_ready),
      .req_i      (idx_req),
      .rsp_valid_o(idx_rsp_valid),
      .rsp_ready_i(idx_rsp_ready),
      .rsp_o      (idx_rsp),
      .reads_o    (idx_reads)
  );

  gemm_scan_tb_rd #(
      .Quota(8)
  ) u_btab_mem (
      .clk_i      (clk),
      .rst_ni     (rst_n),
      .kill_i     (kill),
      .latency_i  (latency),
      .jitter_i   (jitter),
      .stall_pct_i(stall_pct),
      .req_valid_i(btab_req_valid),
      .req_ready_o(btab_req_ready),
      .req_i      (btab_req),
      .rsp_valid_o(btab_rsp_valid),
      .rsp_ready_i(btab_rsp_ready),
      .rsp_o      (btab_rsp),
      .reads_o    (btab_reads)
  );

  // the same scan inside the metadata fetcher, with the merge and sinks on its streams
  logic frow_req_valid, frow_req_ready, frow_rsp_valid, frow_rsp_ready;
  logic fidx_req_valid, fidx_req_ready, fidx_rsp_valid, fidx_rsp_ready;
  logic fbtab_req_valid, fbtab_req_ready, fbtab_rsp_valid, fbtab_rsp_ready;
  logic fbwalk_req_valid, fbwalk_req_ready, fbwalk_rsp_valid, fbwalk_rsp_ready;
  irz_rd_req_t frow_req, fidx_req, fbtab_req, fbwalk_req;
  irz_rd_rsp_t frow_rsp, fidx_rsp, fbtab_rsp, fbwalk_rsp;
  int unsigned frow_reads, fidx_reads, fbtab_reads, fbwalk_reads;
  logic aload_valid, feed_valid, kgrp_valid, bcol_valid;
  logic sink_ready;
  irz_gemm_aload_t aload;
  irz_gemm_feed_t feed;
  irz_gemm_kgrp_t kgrp;
  irz_gemm_bcol_t bcol;

  irz_meta_fetch #(
      .Cfg(Cfg)
  ) fetch (
      .clk_i               (clk),
      .rst_ni              (rst_n),
      .cmd_start_i         (cmd_start && use_fetch),
      .cmd_i               (cmd),
      .kill_i              (kill),
      .idle_o              (fetch_idle),
      .err_valid_o         (fetch_err_valid),
      .err_o               (fetch_err),
      .row_rd_req_valid_o  (frow_req_valid),
      .row_rd_req_ready_i  (frow_req_ready),
      .row_rd_req_o        (frow_req),
      .row_rd_rsp_valid_i  (frow_rsp_valid),
      .row_rd_rsp_ready_o  (frow_rsp_ready),
      .row_rd_rsp_i        (frow_rsp),
      .idx_rd_req_valid_o  (fidx_req_valid),
      .idx_rd_req_ready_i  (fidx_req_ready),
      .idx_rd_req_o        (fidx_req),
      .idx_rd_rsp_valid_i  (fidx_rsp_valid),
      .idx_rd_rsp_ready_o  (fidx_rsp_ready),
      .idx_rd_rsp_i        (fidx_rsp),
      .spmv_row_valid_o    (),
      .spmv_row_ready_i    (1'b1),
      .spmv_row_o          (),
      .spmv_idx_req_valid_i(1'b0),
      .spmv_idx_req_ready_o(),
      .spmv_idx_req_i      ('0),
      .spmv_idx_valid_o    (),
      .spmv_idx_ready_i    (1'b1),
      .spmv_idx_o          (),
      .btab_rd_req_valid_o (fbtab_req_valid),
      .btab_rd_req_ready_i (fbtab_req_ready),
      .btab_rd_req_o       (fbtab_req),
      .btab_rd_rsp_valid_i (fbtab_rsp_valid),
      .btab_rd_rsp_ready_o (fbtab_rsp_ready),
      .btab_rd_rsp_i       (fbtab_rsp),
      .bwalk_rd_req_valid_o(fbwalk_req_valid),
      .bwalk_rd_req_ready_i(fbwalk_req_ready),
      .bwalk_rd_req_o      (fbwalk_req),
      .bwalk_rd_rsp_valid_i(fbwalk_rsp_valid),
      .bwalk_rd_rsp_ready_o(fbwalk_rsp_ready),
      .bwalk_rd_rsp_i      (fbwalk_rsp),
      .aload_valid_o       (aload_valid),
      .aload_ready_i       (sink_ready),
      .aload_o             (aload),
      .feed_valid_o        (feed_valid),
      .feed_ready_i        (sink_ready),
      .feed_o              (feed),
      .kgrp_valid_o        (kgrp_valid),
      .kgrp_ready_i        (sink_ready),
      .kgrp_o              (kgrp),
      .bcol_valid_o        (bcol_valid),
      .bcol_ready_i        (sink_ready),
      .bcol_o              (bcol)
  );

  gemm_scan_tb_rd #(
      .Quota(4)
  ) u_frow_mem (
      .clk_i(clk),
      .rst_ni(rst_n),
      .kill_i(kill),
      .latency_i(latency),
      .jitter_i(jitter),
      .stall_pct_i(stall_pct),
      .req_valid_i(frow_req_valid),
      .req_ready_o(frow_req_ready),
      .req_i(frow_req),
      .rsp_valid_o(frow_rsp_valid),
      .rsp_ready_i(frow_rsp_ready),
      .rsp_o(frow_rsp),
      .reads_o(frow_reads)
  );
  gemm_scan_tb_rd #(
      .Quota(8)
  ) u_fidx_mem (
      .clk_i(clk),
      .rst_ni(rst_n),
      .kill_i(kill),
      .latency_i(latency),
      .jitter_i(jitter),
      .stall_pct_i(stall_pct),
      .req_valid_i(fidx_req_valid),
      .req_ready_o(fidx_req_ready),
      .req_i(fidx_req),
      .rsp_valid_o(fidx_rsp_valid),
      .rsp_ready_i(fidx_rsp_ready),
      .rsp_o(fidx_rsp),
      .reads_o(fidx_reads)
  );
  gemm_scan_tb_rd #(
      .Quota(8)
  ) u_fbtab_mem (
      .clk_i(clk),
      .rst_ni(rst_n),
      .kill_i(kill),
      .latency_i(latency),
      .jitter_i(jitter),
      .stall_pct_i(stall_pct),
      .req_valid_i(fbtab_req_valid),
      .req_ready_o(fbtab_req_ready),
      .req_i(fbtab_req),
      .rsp_valid_o(fbtab_rsp_valid),
      .rsp_ready_i(fbtab_rsp_ready),
      .rsp_o(fbtab_rsp),
      .reads_o(fbtab_reads)
  );
  gemm_scan_tb_rd #(
      .Quota(8)
  ) u_fbwalk_mem (
      .clk_i(clk),
      .rst_ni(rst_n),
      .kill_i(kill),
      .latency_i(latency),
      .jitter_i(jitter),
      .stall_pct_i(stall_pct),
      .req_valid_i(fbwalk_req_valid),
      .req_ready_o(fbwalk_req_ready),
      .req_i(fbwalk_req),
      .rsp_valid_o(fbwalk_rsp_valid),
      .rsp_ready_i(fbwalk_rsp_ready),
      .rsp_o(fbwalk_rsp),
      .reads_o(fbwalk_reads)
  );

  // the plan inside the fetcher is checked like the plan of the scan alone
  assign plan_valid = use_fetch ? fetch.plan_valid : scan_plan_valid;
  assign plan = use_fetch ? fetch.plan : scan_plan;
  assign idle = use_fetch ? fetch_idle : scan_idle;
  assign err_valid = use_fetch ? fetch_err_valid : scan_err_valid;
  assign err = use_fetch ? fetch_err : scan_err;
  assign plan_ready_dut = use_fetch ? fetch.plan_ready : plan_ready;

  always @(posedge clk) begin
    sink_ready <= ($urandom % 100) >= plan_stall_pct;
    if (rst_n && !kill && feed_valid && sink_ready) begin
      if (feed.kind == FeedWinStart) fetch_windows++;
      if (feed.kind == FeedMember) fetch_members++;
    end
  end

  // b colidx reads must stay inside the array
  always @(posedge clk) begin
    if (btab_req_valid && btab_req_ready && (btab_req.addr >= BColidx)) begin
      if (btab_req.addr + 64 <= BColidx || btab_req.addr >= BColidx + 4 * b_idx.size() + 63) begin
        $display("ERROR b index read outside the array at %h", btab_req.addr);
        errors++;
      end
    end
  end

  // matrix builders

  function automatic void clear_matrices();
    a_idx.delete();
    b_idx.delete();
  endfunction

  function automatic void set_b_rows_single(int unsigned stride, int unsigned offset);
    b_ptr = new[kb + 1];
    b_idx.delete();
    for (int unsigned k = 0; k < kb; k++) begin
      b_ptr[k] = b_idx.size();
      b_idx.push_back((k * stride + offset) % nb);
    end
    b_ptr[kb] = b_idx.size();
  endfunction

  function automatic void random_rows(ref longint unsigned ptr[], ref int unsigned idx[$],
                                      input int unsigned rows, input int unsigned cols,
                                      input int unsigned permille);
    ptr = new[rows + 1];
    idx.delete();
    for (int unsigned r = 0; r < rows; r++) begin
      ptr[r] = idx.size();
      for (int unsigned c = 0; c < cols; c++) begin
        if (($urandom % 1000) < permille) idx.push_back(c);
      end
    end
    ptr[rows] = idx.size();
  endfunction

  function automatic void banded(ref longint unsigned ptr[], ref int unsigned idx[$],
                                 input int unsigned rows, input int unsigned half_width);
    ptr = new[rows + 1];
    idx.delete();
    for (int unsigned r = 0; r < rows; r++) begin
      ptr[r] = idx.size();
      for (int c = int'(r) - int'(half_width); c <= int'(r) + int'(half_width); c++) begin
        if (c >= 0 && c < int'(rows)) idx.push_back(c);
      end
    end
    ptr[rows] = idx.size();
  endfunction

  function automatic void load_memory();
    mem_words.delete();
    for (int unsigned i = 0; i <= mb; i++) mem_write64(ARowptr + 8 * i, a_ptr[i]);
    foreach (a_idx[i]) mem_write32(AColidx + 4 * i, a_idx[i]);
    for (int unsigned i = 0; i <= kb; i++) mem_write64(BRowptr + 8 * i, b_ptr[i]);
    foreach (b_idx[i]) mem_write32(BColidx + 4 * i, b_idx[i]);
  endfunction

  function automatic void make_cmd();
    cmd = '0;
    cmd.desc.opcode = opcode;
    cmd.desc.dtype = dtype;
    cmd.desc.a_rowptr = ARowptr;
    cmd.desc.a_colidx = AColidx;
    cmd.desc.a_nnz = a_ptr[mb];
    cmd.desc.b_rowptr = BRowptr;
    cmd.desc.b_colidx = BColidx;
    cmd.desc.b_nnz = b_idx.size();
    cmd.mb = mb;
    cmd.kb = kb;
    cmd.nb = nb;
  endfunction

  // reference window former

  function automatic int unsigned floor8(int unsigned c);
    return c & ~32'd7;
  endfunction

  function automatic int unsigned log_rows(int unsigned rows);
    int unsigned l = 0;
    while ((1 << l) < rows) l++;
    return l;
  endfunction

  function automatic int unsigned b_first_col(int unsigned k);
    int unsigned c = b_idx[b_ptr[k]];
    return (c >= nb) ? nb - 1 : c;
  endfunction

  function automatic int unsigned b_last_col(int unsigned k);
    int unsigned c = b_idx[b_ptr[k+1]-1];
    int unsigned f = b_first_col(k);
    c = (c >= nb) ? nb - 1 : c;
    return (c < f) ? f : c;
  endfunction

  bit          row_has[];
  int unsigned row_min[];
  int unsigned row_max[];
  bit          half;

  function automatic void push_start(int unsigned row0, int unsigned rows, int unsigned wlog,
                                     int unsigned base, bit first_panel, bit last_panel);
    irz_gemm_plan_t p = '0;
    p.kind = PlanWinStart;
    p.win.half = half;
    p.win.row0 = row0;
    p.win.rows = rows;
    p.win.wlog = wlog;
    p.win.col_base = base;
    p.win.first_panel = first_panel;
    p.win.last_panel = last_panel;
    p.win.fifo = (rows == 1);
    p.a_first = a_ptr[row0];
    p.a_count = a_ptr[row0+rows] - a_ptr[row0];
    expected.push_back(p);
    half = !half;
  endfunction

  function automatic void push_entries(int unsigned row0, int unsigned rows);
    for (int unsigned r = row0; r < row0 + rows; r++) begin
      for (longint unsigned pos = a_ptr[r]; pos < a_ptr[r+1]; pos++) begin
        int unsigned k = a_idx[pos];
        if (b_ptr[k+1] > b_ptr[k]) begin
          irz_gemm_plan_t p = '0;
          p.kind = PlanEntry;
          p.row = r - row0;
          p.pos = pos;
          p.k = k;
          p.b_first = b_ptr[k];
          p.b_count = b_ptr[k+1] - b_ptr[k];
          expected.push_back(p);
        end
      end
    end
  endfunction

  function automatic void push_end();
    irz_gemm_plan_t p = '0;
    p.kind = PlanWinEnd;
    expected.push_back(p);
  endfunction

  function automatic void close_window(int unsigned row0, int unsigned rows, bit has,
                                       int unsigned mn);
    push_start(row0, rows, log_rows(rows), has ? floor8(mn) : 0, 1'b1, 1'b1);
    push_entries(row0, rows);
    push_end();
    windows++;
  endfunction

  function automatic void panel_row(int unsigned r, int unsigned h);
    int unsigned base = floor8(row_min[r]);
    bit first = 1'b1;
    forever begin
      int unsigned stop = base + h;
      bit last = row_max[r] < stop;
      int unsigned next = 32'hffff_ffff;
      push_start(r, 1, 0, base, first, last);
      push_entries(r, 1);
      push_end();
      windows++;
      if (last) break;
      // the smallest column at or beyond the pass end over the row's B rows
      for (longint unsigned pos = a_ptr[r]; pos < a_ptr[r+1]; pos++) begin
        int unsigned k = a_idx[pos];
        for (longint unsigned q = b_ptr[k]; q < b_ptr[k+1]; q++) begin
          if (b_idx[q] >= stop && b_idx[q] < next) next = b_idx[q];
        end
      end
      if (next == 32'hffff_ffff) next = stop;
      base  = floor8(next);
      pass_bases.push_back(base);
      first = 1'b0;
    end
  endfunction

  function automatic void build_expected();
    int unsigned h = acc_half_blocks(Cfg, dtype == TypeFp64);
    int unsigned limit;
    bit open = 0;
    int unsigned row0 = 0, rows = 0, wmin = 0, wmax = 0;
    bit whas = 0;
    longint unsigned blocks = 0;
    limit = (Cfg.AwinBytes / 2) / (16 * elem_bytes_in(dtype));
    if (limit > MergeEntries || opcode == OpSymbolic) limit = MergeEntries;
    expected.delete();
    pass_bases.delete();
    half = 0;
    windows = 0;
    entries = 0;
    row_has = new[mb];
    row_min = new[mb];
    row_max = new[mb];
    for (int unsigned r = 0; r < mb; r++) begin
      row_has[r] = 0;
      for (longint unsigned pos = a_ptr[r]; pos < a_ptr[r+1]; pos++) begin
        int unsigned k = a_idx[pos];
        if (b_ptr[k+1] > b_ptr[k]) begin
          entries++;
          if (!row_has[r] || b_first_col(k) < row_min[r]) row_min[r] = b_first_col(k);
          if (!row_has[r] || b_last_col(k) > row_max[r]) row_max[r] = b_last_col(k);
          row_has[r] = 1;
        end
      end
    end
    for (int unsigned r = 0; r < mb; r++) begin
      longint unsigned count = a_ptr[r+1] - a_ptr[r];
      if (row_has[r] && (row_max[r] - floor8(row_min[r]) >= h)) begin
        if (open) close_window(row0, rows, whas, wmin);
        open = 0;
        panel_row(r, h);
        continue;
      end
      if (open) begin
        bit c_has = whas || row_has[r];
        int unsigned c_min = !whas ? row_min[r] : (row_has[r] && row_min[r] < wmin) ? row_min[r] : wmin;
        int unsigned c_max = !whas ? row_max[r] : (row_has[r] && row_max[r] > wmax) ? row_max[r] : wmax;
        int unsigned p = h >> log_rows(rows + 1);
        if ((rows + 1 <= Cfg.MaxWindowRows) && (blocks + count <= limit) &&
            (!c_has || (c_max - floor8(
                c_min
            ) < p))) begin
          rows++;
          whas = c_has;
          wmin = c_min;
          wmax = c_max;
          blocks += count;
          continue;
        end
        close_window(row0, rows, whas, wmin);
      end
      open   = 1;
      row0   = r;
      rows   = 1;
      whas   = row_has[r];
      wmin   = row_min[r];
      wmax   = row_max[r];
      blocks = count;
    end
    if (open) close_window(row0, rows, whas, wmin);
  endfunction

  // plan checker

  int unsigned     checked;
  longint unsigned cycle;
  longint unsigned start_cycle;
  longint unsigned last_plan_cycle;

  always @(posedge clk) begin
    cycle++;
    plan_ready <= ($urandom % 100) >= plan_stall_pct;
  end

  function automatic bit same(irz_gemm_plan_t got, irz_gemm_plan_t exp);
    if (got.kind != exp.kind) return 0;
    case (exp.kind)
      PlanWinStart:
      return got.win == exp.win && got.a_first == exp.a_first && got.a_count == exp.a_count;
      PlanEntry:
      return got.row == exp.row && got.pos == exp.pos && got.k == exp.k &&
          got.b_first == exp.b_first && got.b_count == exp.b_count;
      default: return 1;
    endcase
  endfunction

  longint unsigned win_start_cycle[$];

  always @(posedge clk) begin
    if (rst_n && !kill && plan_valid && plan_ready_dut) begin
      last_plan_cycle = cycle;
      if (plan.kind == PlanWinStart) win_start_cycle.push_back(cycle);
      if (expected.size() == 0) begin
        $display("ERROR unexpected plan record kind %0d", plan.kind);
        errors++;
      end else begin
        if (!same(plan, expected[0])) begin
          if (errors < 10) begin
            $display(
                "ERROR plan record %0d: got %0d win %p a %0d+%0d row %0d pos %0d k %0d b %0d+%0d",
                checked, plan.kind, plan.win, plan.a_first, plan.a_count, plan.row, plan.pos,
                plan.k, plan.b_first, plan.b_count);
            $display("      expected %0d win %p a %0d+%0d row %0d pos %0d k %0d b %0d+%0d",
                     expected[0].kind, expected[0].win, expected[0].a_first, expected[0].a_count,
                     expected[0].row, expected[0].pos, expected[0].k, expected[0].b_first,
                     expected[0].b_count);
          end
          errors++;
        end
        void'(expected.pop_front());
        checked++;
      end
    end
  end

  // command sequencing

  // rst_n falls before the first clock edge, so every asynchronous reset sees an edge
  task automatic reset_dut();
    rst_n = 1'b1;
    #1;
    rst_n = 1'b0;
    kill = 1'b0;
    cmd_start = 1'b0;
    repeat (5) @(posedge clk);
    rst_n <= 1'b1;
    repeat (2) @(posedge clk);
  endtask

  task automatic start_cmd();
    load_memory();
    make_cmd();
    build_expected();
    checked = 0;
    win_start_cycle.delete();
    @(negedge clk);
    cmd_start   = 1'b1;
    start_cycle = cycle;
    @(negedge clk);
    cmd_start = 1'b0;
  endtask

  task automatic run_cmd(longint unsigned limit_cycles);
    int unsigned plan_records;
    int unsigned feed_windows_before;
    feed_windows_before = fetch_windows;
    start_cmd();
    plan_records = expected.size();
    fork
      begin
        wait (expected.size() == 0);
        @(negedge clk);
        while (!idle) @(negedge clk);
      end
      begin
        // the merge walks B once per panel pass, so the watchdog is longer behind it
        repeat (use_fetch ? 8 * limit_cycles : limit_cycles) @(posedge clk);
        $display("ERROR timeout with %0d plan records left", expected.size());
        errors++;
      end
      begin
        forever begin
          @(posedge clk);
          if (err_valid) begin
            $display("ERROR unexpected error event code %0d addr %h", err.code, err.addr);
            errors++;
          end
        end
      end
    join_any
    disable fork;
    repeat (20) @(posedge clk);
    if (!idle) begin
      if (use_fetch) begin
        $display("fetcher idle flags: scan %0d merge %0d", fetch.scan_idle, fetch.merge_idle);
      end
      $display("ERROR not idle after the command");
      errors++;
    end
    if (use_fetch && (fetch_windows - feed_windows_before != windows)) begin
      $display("ERROR %0d feed windows, expected %0d", fetch_windows - feed_windows_before,
               windows);
      errors++;
    end
    $display("command: %0d windows, %0d entries, %0d plan records, %0d cycles to the last record",
             windows, entries, plan_records, last_plan_cycle - start_cycle);
    if (use_fetch) begin
      $display("reads: rowptr %0d, colidx %0d, b table %0d", frow_reads, fidx_reads, fbtab_reads);
    end else begin
      $display("reads: rowptr %0d, colidx %0d, b table %0d", row_reads, idx_reads, btab_reads);
    end
    if (win_start_cycle.size() > 8) begin
      int unsigned n = win_start_cycle.size();
      $display("window starts: %0d cycles apart on average after the fourth window",
               (win_start_cycle[n-1] - win_start_cycle[3]) / (n - 4));
    end
  endtask

  task automatic expect_error(irz_status_e code, longint unsigned addr,
                              longint unsigned limit_cycles);
    bit seen = 0;
    start_cmd();
    fork
      begin
        forever begin
          @(posedge clk);
          if (err_valid) begin
            if (seen) begin
              $display("ERROR second error event");
              errors++;
            end
            seen = 1;
            if (err.code != code || err.addr != addr) begin
              $display("ERROR error event code %0d addr %h, expected %0d addr %h", err.code,
                       err.addr, code, addr);
              errors++;
            end
          end
        end
      end
      begin
        repeat (limit_cycles) @(posedge clk);
      end
    join_any
    disable fork;
    if (!seen) begin
      $display("ERROR no error event");
      errors++;
    end
    kill_cmd();
  endtask

  task automatic kill_cmd();
    @(negedge clk);
    kill = 1'b1;
    repeat (3) @(negedge clk);
    while (!idle) @(negedge clk);
    kill = 1'b0;
    expected.delete();
    repeat (3) @(negedge clk);
  endtask

  // test cases

  task automatic case_banded(int unsigned blocks);
    mb = blocks;
    kb = blocks;
    nb = blocks;
    banded(a_ptr, a_idx, mb, 4);
    banded(b_ptr, b_idx, kb, 4);
  endtask

  task automatic case_random(int unsigned rows, int unsigned permille);
    mb = rows;
    kb = rows + 7;
    nb = rows * 20;
    random_rows(a_ptr, a_idx, mb, kb, permille);
    random_rows(b_ptr, b_idx, kb, nb, permille / 2);
  endtask

  // rows reaching column spans chosen through single-block B rows
  task automatic case_spans();
    int unsigned spans[] = '{2047, 2048, 3 * 2048 + 5, 0, 127, 2047};
    mb = 12;
    kb = 4096;
    nb = 8200;
    b_ptr = new[kb + 1];
    b_idx.delete();
    for (int unsigned k = 0; k < kb; k++) begin
      b_ptr[k] = b_idx.size();
      if (k % 5 != 4) b_idx.push_back(k * 2);
    end
    b_ptr[kb] = b_idx.size();
    a_ptr = new[mb + 1];
    a_idx.delete();
    for (int unsigned r = 0; r < mb; r++) begin
      int unsigned lo = 8 * r + 1;
      a_ptr[r] = a_idx.size();
      a_idx.push_back(lo);
      for (int unsigned k = lo + 3; k < lo + spans[r%6] / 2; k += 97) a_idx.push_back(k);
      if (spans[r%6] / 2 > 3 && lo + spans[r%6] / 2 < kb) a_idx.push_back(lo + spans[r%6] / 2);
    end
    a_ptr[mb] = a_idx.size();
  endtask

  // P and P + 1 around the fit of two and of sixteen rows
  task automatic case_boundary(int unsigned lo, int unsigned hi);
    mb = 40;
    kb = 64;
    nb = 4096;
    b_ptr = new[kb + 1];
    b_idx.delete();
    for (int unsigned k = 0; k < kb; k++) begin
      b_ptr[k] = b_idx.size();
      b_idx.push_back(lo + k);
      b_idx.push_back(hi + k);
    end
    b_ptr[kb] = b_idx.size();
    a_ptr = new[mb + 1];
    a_idx.delete();
    for (int unsigned r = 0; r < mb; r++) begin
      a_ptr[r] = a_idx.size();
      if (r % 7 != 3) a_idx.push_back(0);
    end
    a_ptr[mb] = a_idx.size();
  endtask

  // rows of 100 blocks inside eight columns, so the A block limit closes every window
  task automatic case_blocks();
    mb = 40;
    kb = 200;
    nb = 16;
    set_b_rows_single(1, 0);
    for (int unsigned k = 0; k < kb; k++) b_idx[k] = k % 8;
    a_ptr = new[mb + 1];
    a_idx.delete();
    for (int unsigned r = 0; r < mb; r++) begin
      a_ptr[r] = a_idx.size();
      for (int unsigned k = r % 2; k < kb; k += 2) a_idx.push_back(k);
    end
    a_ptr[mb] = a_idx.size();
  endtask

  task automatic case_dense_row();
    mb = 6;
    kb = 2048;
    nb = 8192;
    set_b_rows_single(3, 1);
    a_ptr = new[mb + 1];
    a_idx.delete();
    for (int unsigned r = 0; r < mb; r++) begin
      a_ptr[r] = a_idx.size();
      if (r == 2) for (int unsigned k = 0; k < 2000; k++) a_idx.push_back(k);
      else a_idx.push_back(r * 5);
    end
    a_ptr[mb] = a_idx.size();
  endtask

  initial begin
    string test;
    int unsigned seed;
    longint unsigned budget;
    if (!$value$plusargs("test=%s", test)) test = "random";
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("latency=%d", latency)) latency = 300;
    if (!$value$plusargs("jitter=%d", jitter)) jitter = 100;
    if (!$value$plusargs("stall=%d", stall_pct)) stall_pct = 0;
    if (!$value$plusargs("plan_stall=%d", plan_stall_pct)) plan_stall_pct = 0;
    if (!$value$plusargs("budget=%d", budget)) budget = 0;
    use_fetch = $test$plusargs("fetch");
    fetch_windows = 0;
    fetch_members = 0;
    void'($urandom(seed));
    errors = 0;
    cycle  = 0;
    dtype  = TypeFp32;
    opcode = OpSpgemm;
    reset_dut();

    case (test)
      "banded": begin
        case_banded(1024);
        run_cmd(400000);
        if (budget != 0 && last_plan_cycle - start_cycle > budget) begin
          $display("ERROR banded scan took %0d cycles, budget %0d", last_plan_cycle - start_cycle,
                   budget);
          errors++;
        end
      end
      "random": begin
        case_random(150, 60);
        run_cmd(400000);
        opcode = OpSymbolic;
        case_random(90, 120);
        run_cmd(400000);
        opcode = OpSpgemm;
        dtype  = TypeFp64;
        case_random(120, 200);
        run_cmd(400000);
      end
      "spans": begin
        case_spans();
        run_cmd(400000);
        dtype = TypeFp64;
        run_cmd(400000);
      end
      "boundary": begin
        case_boundary(5, 132);
        run_cmd(200000);
        case_boundary(7, 2054);
        run_cmd(200000);
        case_boundary(0, 127);
        run_cmd(200000);
      end
      "blocks": begin
        case_blocks();
        run_cmd(200000);
        dtype = TypeFp64;
        run_cmd(200000);
        dtype = TypeInt8;
        run_cmd(200000);
        opcode = OpSymbolic;
        dtype  = TypeFp32;
        run_cmd(200000);
      end
      "conflicts": begin
        // b rows far apart in k share table slots within one window
        mb = 300;
        kb = 3000;
        nb = 700;
        random_rows(a_ptr, a_idx, mb, kb, 5);
        random_rows(b_ptr, b_idx, kb, nb, 3);
        run_cmd(400000);
      end
      "bad_a": begin
        // index at kb
        case_banded(40);
        a_idx[50] = kb;
        expect_error(StatusBadColidx, AColidx + 4 * 50, 20000);
        // index not above its predecessor in the row
        case_banded(40);
        a_idx[61] = a_idx[60];
        expect_error(StatusBadColidx, AColidx + 4 * 61, 20000);
        // decreasing row pointer
        case_banded(40);
        a_ptr[20] = a_ptr[19] - 1;
        expect_error(StatusBadRowptr, ARowptr + 8 * 20, 20000);
        // a clean command after the errors
        case_banded(40);
        run_cmd(100000);
      end
      "dense_row": begin
        case_dense_row();
        run_cmd(400000);
      end
      "bad_b_rowptr": begin
        // row 9 of B is referenced and its end pointer is below its start
        case_banded(40);
        b_ptr[10] = b_ptr[9] - 1;
        expect_error(StatusBadRowptr, BRowptr + 8 * 10, 20000);
        // the last entry of B differs from its nnz
        case_banded(40);
        b_ptr[40] = b_ptr[40] + 1;
        expect_error(StatusBadRowptr, BRowptr + 8 * 40, 20000);
        // a decreasing pointer in rows that A never references is not seen
        case_banded(40);
        for (int unsigned r = 0; r < 40; r++) begin
          a_ptr[r] = 0;
        end
        a_idx.delete();
        a_idx.push_back(0);
        a_ptr[40] = 1;
        b_ptr[20] = 0;
        run_cmd(100000);
      end
      "empty_window": begin
        // the second window has rows but no blocks
        case_banded(40);
        for (int unsigned r = 0; r < 40; r++) begin
          a_ptr[r] = 0;
        end
        a_idx.delete();
        a_idx.push_back(0);
        a_ptr[40] = 1;
        run_cmd(100000);
      end
      "entry_then_empty": begin
        // one block at (0, 0) of 64 block rows, so the second window has no entry
        case_banded(64);
        a_idx.delete();
        a_idx.push_back(0);
        a_ptr[0] = 0;
        for (int unsigned r = 1; r <= 64; r++) begin
          a_ptr[r] = 1;
        end
        run_cmd(100000);
        opcode = OpSymbolic;
        run_cmd(100000);
        opcode = OpSpgemm;

        // one block whose B row spans 1,024 columns, then 70 rows without blocks
        mb = 71;
        kb = 4;
        nb = 1024;
        b_ptr = new[kb + 1];
        b_idx.delete();
        for (int unsigned k = 0; k < kb; k++) begin
          b_ptr[k] = b_idx.size();
          if (k == 0) for (int unsigned c = 0; c < 1024; c++) b_idx.push_back(c);
        end
        b_ptr[kb] = b_idx.size();
        a_ptr = new[mb + 1];
        a_idx.delete();
        a_idx.push_back(0);
        a_ptr[0] = 0;
        for (int unsigned r = 1; r <= mb; r++) begin
          a_ptr[r] = 1;
        end
        run_cmd(200000);
        opcode = OpSymbolic;
        run_cmd(200000);
        opcode = OpSpgemm;

        // the same with 1,500 columns, so the block is a one-row FIFO window
        nb = 1500;
        b_idx.delete();
        for (int unsigned c = 0; c < 1500; c++) b_idx.push_back(c);
        for (int unsigned k = 1; k <= kb; k++) b_ptr[k] = 1500;
        run_cmd(200000);
        opcode = OpSymbolic;
        run_cmd(200000);
        opcode = OpSpgemm;
      end
      "kill_restart": begin
        case_random(150, 60);
        start_cmd();
        repeat (1500) @(posedge clk);
        kill_cmd();
        case_random(100, 80);
        run_cmd(400000);
      end
      default: $fatal(1, "unknown test %s", test);
    endcase

    if (use_fetch) begin
      $display("fetcher: %0d feed windows, %0d members, %0d walk reads", fetch_windows,
               fetch_members, fbwalk_reads);
      if (fetch_windows == 0) begin
        $display("ERROR no window left the fetcher");
        errors++;
      end
    end
    if (errors == 0) $display("PASS %s", test);
    else $display("FAIL %s with %0d errors", test, errors);
    $finish;
  end

endmodule
