module convert_tb;

  import irz_pkg::*;

  localparam longint unsigned WatchdogCycles = 5000000;
  localparam int unsigned Channels = 2;
  localparam int unsigned Ports = 2;
  localparam longint unsigned TailLimit = 4096;

  typedef struct {
    longint unsigned addr;
    int unsigned     len;
    longint unsigned due;
  } burst_t;

  logic                    clk;
  logic                    rst_n;
  logic                    cmd_start;
  irz_cmd_t                cmd;
  logic                    kill;
  logic                    idle;
  logic                    err_valid;
  irz_err_t                err;
  logic            [  1:0] rd_req_valid;
  logic            [  1:0] rd_req_ready;
  irz_rd_req_t             rd_req         [       2];
  logic            [  1:0] rd_rsp_valid;
  logic            [  1:0] rd_rsp_ready;
  irz_rd_rsp_t             rd_rsp         [       2];
  logic            [  1:0] wr_valid;
  logic            [  1:0] wr_ready;
  irz_wr_beat_t            wr             [       2];
  logic            [ 63:0] count;
  logic                    cap_overflow;

  // bench settings
  int unsigned             seed;
  string                   test;
  int unsigned             latency;
  int unsigned             jitter;
  int unsigned             req_rate;
  int unsigned             rsp_rate;
  int unsigned             wr_rate;
  int unsigned             errors;
  int unsigned             read_errors;
  int unsigned             write_errors;
  int unsigned             event_errors;
  longint unsigned         cycle_count;

  // memory by 64-byte beat
  logic            [511:0] mem            [longint unsigned];
  logic            [511:0] exp_data       [longint unsigned];
  logic            [ 63:0] exp_mask       [longint unsigned];
  logic            [ 63:0] got_mask       [longint unsigned];
  longint unsigned         bad_beat;
  bit                      bad_beat_on;
  bit                      saw_rsp_err;
  longint unsigned         last_rsp_cycle;
  longint unsigned         tail_cycles;
  longint unsigned         rsp_err_cycle;
  int unsigned             late_requests  [Channels];

  // current source and destination
  longint unsigned         src_rowptr;
  longint unsigned         src_colidx;
  longint unsigned         src_values;
  longint unsigned         dst_rowptr;
  longint unsigned         dst_colidx;
  longint unsigned         dst_values;
  longint unsigned         nnz;
  longint unsigned         cap;
  int unsigned             rows;
  int unsigned             cols;
  int unsigned             esize;
  longint unsigned         rowptr_q       [       $];
  int unsigned             colidx_q       [       $];
  longint unsigned         values_q       [       $];

  burst_t                  bursts         [Channels]         [$];
  int unsigned             beat_pos       [Channels];

  irz_convert dut (
      .clk_i         (clk),
      .rst_ni        (rst_n),
      .cmd_start_i   (cmd_start),
      .cmd_i         (cmd),
      .kill_i        (kill),
      .idle_o        (idle),
      .err_valid_o   (err_valid),
      .err_o         (err),
      .rd_req_valid_o(rd_req_valid),
      .rd_req_ready_i(rd_req_ready),
      .rd_req_o      (rd_req),
      .rd_rsp_valid_i(rd_rsp_valid),
      .rd_rsp_ready_o(rd_rsp_ready),
      .rd_rsp_i      (rd_rsp),
      .wr_valid_o    (wr_valid),
      .wr_ready_i    (wr_ready),
      .wr_o          (wr),
      .count_o       (count),
      .cap_overflow_o(cap_overflow)
  );

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  always @(posedge clk) begin
    cycle_count <= cycle_count + 1;
    if (cycle_count > WatchdogCycles) $fatal(1, "watchdog: no end after %0d cycles", cycle_count);
  end

  function automatic bit chance(int unsigned percent);
    return ($urandom % 100) < percent;
  endfunction

  function automatic longint unsigned beat_of(longint unsigned addr);
    return addr >> 6;
  endfunction

  function automatic bit overlaps(longint unsigned beat, longint unsigned base,
                                  longint unsigned bytes);
    if (bytes == 0) return 0;
    return (beat >= beat_of(base)) && (beat <= beat_of(base + bytes - 1));
  endfunction

  function automatic void put_bytes(longint unsigned addr, longint unsigned value, int unsigned n);
    for (int unsigned b = 0; b < n; b++) begin
      longint unsigned a = addr + b;
      if (!mem.exists(beat_of(a))) mem[beat_of(a)] = {16{$urandom}};
      mem[beat_of(a)][8*(a%64)+:8] = value[8*b+:8];
    end
  endfunction

  function automatic void expect_bytes(longint unsigned addr, logic [1023:0] value, int unsigned n);
    int unsigned b = 0;
    // whole aligned beats first, bytes for the rest
    while (b + 64 <= n && (addr + b) % 64 == 0) begin
      exp_mask[beat_of(addr+b)] = '1;
      exp_data[beat_of(addr+b)] = value[8*b+:512];
      b += 64;
    end
    for (; b < n; b++) begin
      longint unsigned a = addr + b;
      if (!exp_mask.exists(beat_of(a))) begin
        exp_mask[beat_of(a)] = '0;
        exp_data[beat_of(a)] = '0;
      end
      exp_mask[beat_of(a)][a%64] = 1'b1;
      exp_data[beat_of(a)][8*(a%64)+:8] = value[8*b+:8];
    end
  endfunction

  // read channels in order, with latency, jitter and random gaps
  always @(posedge clk) begin
    for (int c = 0; c < Channels; c++) begin
      if (!rst_n || kill) begin
        bursts[c].delete();
        beat_pos[c] = 0;
        rd_rsp_valid[c] <= 1'b0;
        rd_req_ready[c] <= 1'b0;
      end else begin
        if (rd_req_valid[c] && rd_req_ready[c] && rsp_err_cycle != 0 &&
            cycle_count > rsp_err_cycle + 1) begin
          late_requests[c]++;
          if (late_requests[c] > 1) begin
            $display("ERROR: channel %0d request %h after the read error", c, rd_req[c].addr);
            read_errors++;
          end
        end
        if (rd_req_valid[c] && rd_req_ready[c]) begin
          automatic burst_t burst;
          automatic longint unsigned first = beat_of(rd_req[c].addr);
          if (rd_req[c].addr[5:0] != 0 || rd_req[c].addr[7:6] + rd_req[c].len > 3) begin
            $display("ERROR: channel %0d request %h len %0d leaves its granule", c, rd_req[c].addr,
                     rd_req[c].len);
            read_errors++;
          end
          for (int unsigned i = 0; i <= rd_req[c].len; i++) begin
            automatic bit inside_src;
            if (c == 0) begin
              inside_src = overlaps(first + i, src_rowptr, 8 * (rows + 1)) ||
                  overlaps(first + i, src_colidx, 4 * nnz);
            end else begin
              inside_src = overlaps(first + i, src_values, esize * nnz);
            end
            if (!inside_src) begin
              $display("ERROR: channel %0d reads beat %h outside the source arrays", c,
                       (first + i) << 6);
              read_errors++;
            end
          end
          burst.addr = rd_req[c].addr;
          burst.len  = rd_req[c].len;
          burst.due  = cycle_count + latency + ($urandom % (jitter + 1));
          bursts[c].push_back(burst);
        end
        if (rd_rsp_valid[c] && rd_rsp_ready[c]) begin
          last_rsp_cycle = cycle_count;
          if (rd_rsp[c].last) begin
            void'(bursts[c].pop_front());
            beat_pos[c] = 0;
          end else begin
            beat_pos[c]++;
          end
        end
        rd_req_ready[c] <= chance(req_rate);
        if (bursts[c].size() != 0 && bursts[c][0].due <= cycle_count && chance(rsp_rate)) begin
          automatic longint unsigned beat = beat_of(bursts[c][0].addr) + beat_pos[c];
          rd_rsp_valid[c] <= 1'b1;
          rd_rsp[c].data <= mem.exists(beat) ? mem[beat] : {16{32'hA5A5_5A5A}};
          rd_rsp[c].last <= (beat_pos[c] == bursts[c][0].len);
          rd_rsp[c].err <= bad_beat_on && (beat_of(
              bursts[c][0].addr
          ) <= bad_beat) && (bad_beat <= beat_of(
              bursts[c][0].addr
          ) + bursts[c][0].len);
        end else begin
          rd_rsp_valid[c] <= 1'b0;
        end
        if (rd_rsp_valid[c] && rd_rsp[c].err && !saw_rsp_err) begin
          saw_rsp_err   = 1;
          rsp_err_cycle = cycle_count;
        end
      end
    end
  end

  // write port checks
  always @(posedge clk) begin
    for (int p = 0; p < Ports; p++) begin
      if (rst_n && wr_valid[p] && wr_ready[p]) begin
        automatic longint unsigned beat = beat_of(wr[p].addr);
        automatic longint unsigned low;
        automatic longint unsigned high;
        if (wr[p].addr[5:0] != 0 || wr[p].len != 0 || !wr[p].last || wr[p].addr[8] != p) begin
          $display("ERROR: port %0d beat %h has a bad shape", p, wr[p].addr);
          write_errors++;
        end
        case (wr[p].region)
          RegionOut0: begin
            low  = dst_rowptr;
            high = dst_rowptr + 8 * ((rows + 3) / 4 + 1);
          end
          RegionOut1: begin
            low  = dst_colidx;
            high = dst_colidx + 4 * cap;
          end
          default: begin
            low  = dst_values;
            high = dst_values + 16 * esize * cap;
          end
        endcase
        for (int unsigned b = 0; b < 64; b++) begin
          if (wr[p].strb[b]) begin
            automatic longint unsigned a = wr[p].addr + b;
            if (a < low || a >= high) begin
              $display("ERROR: byte %h written outside region %0d", a, wr[p].region);
              write_errors++;
              break;
            end
            if (!exp_mask.exists(beat) || !exp_mask[beat][b]) begin
              if (!kill_seen) begin
                $display("ERROR: byte %h written but not defined", a);
                write_errors++;
              end
              break;
            end
            if (exp_data[beat][8*b+:8] != wr[p].data[8*b+:8] && !kill_seen) begin
              $display("ERROR: byte %h = %h, expected %h", a, wr[p].data[8*b+:8],
                       exp_data[beat][8*b+:8]);
              write_errors++;
              break;
            end
          end
        end
        if (!got_mask.exists(beat)) got_mask[beat] = '0;
        got_mask[beat] |= wr[p].strb;
      end
      wr_ready[p] <= rst_n && chance(wr_rate);
    end
  end

  // command processor side
  bit kill_seen;
  bit err_seen;
  irz_err_t err_got;

  always @(posedge clk) begin
    if (err_valid) begin
      if (err_seen) begin
        $display("ERROR: second error event %0d at %h", err.code, err.addr);
        event_errors++;
      end
      err_seen = 1;
      err_got  = err;
    end
  end

  task automatic pick_bases();
    src_rowptr = 64'h0000_0001_0000_0000 + 8 * ($urandom % 64);
    src_colidx = 64'h0000_0002_0000_0000 + 4 * ($urandom % 64);
    src_values = 64'h0000_0003_0000_0000 + esize * ($urandom % 64);
    dst_rowptr = 64'h0000_0004_0000_0000 + 8 * ($urandom % 64);
    dst_colidx = 64'h0000_0005_0000_0000 + 4 * ($urandom % 64);
    dst_values = 64'h0000_0006_0000_0000 + 64 * ($urandom % 8);
  endtask

  // random sorted columns of one row
  task automatic row_columns(int unsigned n, int unsigned limit, int unsigned low,
                             ref int unsigned out[$]);
    bit taken[int unsigned];
    out.delete();
    if (longint'(n) * 2 > longint'(limit - low)) begin
      for (int unsigned c = low; c < limit; c++) taken[c] = 1;
      while (taken.size() > n) begin
        int unsigned drop = low + $urandom % (limit - low);
        if (taken.exists(drop)) taken.delete(drop);
      end
    end else begin
      while (taken.size() < n) taken[low+$urandom%(limit-low)] = 1;
    end
    foreach (taken[c]) out.push_back(c);
  endtask

  // per-row counts up to max_per_row, and col_low moves the indices toward k
  task automatic make_matrix(int unsigned m, int unsigned k, int unsigned max_per_row,
                             int unsigned empty_rate, int unsigned col_low);
    longint unsigned mask = (esize == 8) ? 64'hFFFF_FFFF_FFFF_FFFF : (64'd1 << (8 * esize)) - 1;
    rows = m;
    cols = k;
    rowptr_q.delete();
    colidx_q.delete();
    values_q.delete();
    rowptr_q.push_back(0);
    for (int unsigned i = 0; i < m; i++) begin
      int unsigned n = chance(empty_rate) ? 0 : $urandom % (max_per_row + 1);
      int unsigned picked[$];
      if (n > k - col_low) n = k - col_low;
      row_columns(n, k, col_low, picked);
      foreach (picked[j]) begin
        colidx_q.push_back(picked[j]);
        // stored zeros must still make a block
        values_q.push_back(chance(5) ? 0 : ({$urandom, $urandom} & mask));
      end
      rowptr_q.push_back(colidx_q.size());
    end
    nnz = colidx_q.size();
  endtask

  // uniform positions without replacement, as scipy.sparse.random draws them
  task automatic make_random(int unsigned m, int unsigned k, int unsigned density_ppm);
    longint unsigned mask = (esize == 8) ? 64'hFFFF_FFFF_FFFF_FFFF : (64'd1 << (8 * esize)) - 1;
    longint unsigned total = (longint'(m) * k * density_ppm + 500_000) / 1_000_000;
    bit taken[longint unsigned];
    int unsigned row;
    rows = m;
    cols = k;
    rowptr_q.delete();
    colidx_q.delete();
    values_q.delete();
    while (taken.size() < total) taken[longint'($urandom%m)*k+$urandom%k] = 1;
    rowptr_q.push_back(0);
    row = 0;
    foreach (taken[key]) begin
      while (key / k > row) begin
        rowptr_q.push_back(colidx_q.size());
        row++;
      end
      colidx_q.push_back(key % k);
      values_q.push_back({$urandom, $urandom} & mask);
    end
    while (row < m) begin
      rowptr_q.push_back(colidx_q.size());
      row++;
    end
    nnz = colidx_q.size();
  endtask

  task automatic load_memory();
    mem.delete();
    foreach (rowptr_q[i]) put_bytes(src_rowptr + 8 * i, rowptr_q[i], 8);
    foreach (colidx_q[i]) put_bytes(src_colidx + 4 * i, colidx_q[i], 4);
    foreach (values_q[i]) put_bytes(src_values + esize * i, values_q[i], esize);
  endtask

  // expected destination from the CSR arrays, written from the format definitions
  function automatic longint unsigned build_expected();
    int unsigned mb = (rows + 3) / 4;
    longint unsigned blocks = 0;
    exp_data.delete();
    exp_mask.delete();
    got_mask.delete();
    expect_bytes(dst_rowptr, 0, 8);
    for (int unsigned bi = 0; bi < mb; bi++) begin
      logic [1023:0] found[int unsigned];
      for (int unsigned r = 0; r < 4 && 4 * bi + r < rows; r++) begin
        int unsigned row = 4 * bi + r;
        for (longint unsigned p = rowptr_q[row]; p < rowptr_q[row+1]; p++) begin
          int unsigned bc = colidx_q[p] / 4;
          int unsigned pos = 4 * r + colidx_q[p] % 4;
          if (!found.exists(bc)) found[bc] = '0;
          for (int unsigned b = 0; b < esize; b++) begin
            found[bc][8*(esize*pos+b)+:8] = values_q[p][8*b+:8];
          end
        end
      end
      foreach (found[bc]) begin
        if (blocks < cap) begin
          expect_bytes(dst_colidx + 4 * blocks, bc, 4);
          expect_bytes(dst_values + 16 * esize * blocks, found[bc], 16 * esize);
        end
        blocks++;
      end
      expect_bytes(dst_rowptr + 8 * (bi + 1), blocks, 8);
    end
    return blocks;
  endfunction

  task automatic start_command(irz_dtype_e dtype);
    cmd = '0;
    cmd.desc.opcode = OpConvert;
    cmd.desc.dtype = dtype;
    cmd.desc.m = rows;
    cmd.desc.k = cols;
    cmd.desc.a_rowptr = src_rowptr;
    cmd.desc.a_colidx = src_colidx;
    cmd.desc.a_values = src_values;
    cmd.desc.a_nnz = nnz;
    cmd.desc.c_rowptr = dst_rowptr;
    cmd.desc.c_colidx = dst_colidx;
    cmd.desc.c_values = dst_values;
    cmd.desc.cap = cap;
    cmd.mb = BlkDimW'((rows + 3) / 4);
    cmd.kb = BlkDimW'((longint'(cols) + 3) / 4);
    err_seen = 0;
    kill_seen = 0;
    saw_rsp_err = 0;
    rsp_err_cycle = 0;
    late_requests = '{default: 0};
    @(posedge clk);
    cmd_start <= 1'b1;
    @(posedge clk);
    cmd_start <= 1'b0;
  endtask

  // kill on an error event, a read error or an abort, as the command processor does
  task automatic wait_command(int unsigned abort_after, output longint unsigned cycles);
    longint unsigned begin_cycle = cycle_count;
    int unsigned waited = 0;
    repeat (2) @(posedge clk);
    while (!idle || kill) begin
      if (!kill && (err_seen || saw_rsp_err || (abort_after != 0 && waited >= abort_after))) begin
        kill <= 1'b1;
        kill_seen = 1;
      end else if (kill && idle) begin
        kill <= 1'b0;
      end
      @(posedge clk);
      waited++;
    end
    cycles = cycle_count - begin_cycle;
    tail_cycles = cycle_count - last_rsp_cycle;
    // the completion bound of the specification, with no write stalls to exclude
    if (wr_rate == 100 && !kill_seen && tail_cycles > TailLimit) begin
      $display("ERROR: idle %0d cycles after the last read response, limit %0d", tail_cycles,
               TailLimit);
      errors++;
    end
  endtask

  function automatic int unsigned elem_size(irz_dtype_e dtype);
    case (dtype)
      TypeFp64: return 8;
      TypeFp32: return 4;
      TypeBf16: return 2;
      default:  return 1;
    endcase
  endfunction

  task automatic check_result(longint unsigned blocks, string name);
    int unsigned missing = 0;
    foreach (exp_mask[beat]) begin
      logic [63:0] got = got_mask.exists(beat) ? got_mask[beat] : '0;
      if ((got & exp_mask[beat]) != exp_mask[beat]) missing++;
    end
    if (missing != 0) begin
      $display("ERROR: %s: %0d expected beats not fully written", name, missing);
      errors++;
    end
    if (count != blocks || cap_overflow != (blocks > cap)) begin
      $display("ERROR: %s: count %0d overflow %0d, expected %0d and %0d", name, count,
               cap_overflow, blocks, blocks > cap);
      errors++;
    end
    if (err_seen) begin
      $display("ERROR: %s: unexpected error %0d at %h", name, err_got.code, err_got.addr);
      errors++;
    end
  endtask

  // one full conversion, checked against the expected image
  task automatic run_case(string name, irz_dtype_e dtype, int unsigned m, int unsigned k,
                          int unsigned max_per_row, int unsigned empty_rate, int unsigned col_low,
                          int signed cap_delta);
    longint unsigned blocks;
    longint unsigned cycles;
    esize = elem_size(dtype);
    pick_bases();
    make_matrix(m, k, max_per_row, empty_rate, col_low);
    load_memory();
    cap = 64'hFFFF_FFFF;
    blocks = build_expected();
    cap = (longint'(blocks) + cap_delta < 0) ? 0 : longint'(blocks) + cap_delta;
    blocks = build_expected();
    start_command(dtype);
    wait_command(0, cycles);
    check_result(blocks, name);
    $display("case %s type=%0d m=%0d k=%0d nnz=%0d blocks=%0d cap=%0d cycles=%0d tail=%0d", name,
             dtype, m, k, nnz, blocks, cap, cycles, tail_cycles);
  endtask

  // a malformed source must stop with the one error it holds
  task automatic run_error(string name, irz_dtype_e dtype, int unsigned kind);
    longint unsigned cycles;
    irz_status_e want_code;
    longint unsigned want_addr;
    int unsigned row;
    longint unsigned p;
    esize = elem_size(dtype);
    pick_bases();
    do begin
      make_matrix(23, 45, 9, 10, 0);
    end while (nnz < 20);
    cap = 64'hFFFF_FFFF;
    want_code = StatusBadRowptr;
    row = 1 + $urandom % (rows - 2);
    case (kind)
      0: begin
        rowptr_q[0] = 1;
        want_addr   = src_rowptr;
      end
      1: begin
        // an entry far above nnz, caught at the next entry, and never used for a read
        rowptr_q[row] = nnz + 1000;
        want_addr = src_rowptr + 8 * (row + 1);
      end
      2: begin
        rowptr_q[rows] = nnz + 1;
        want_addr = src_rowptr + 8 * rows;
      end
      3: begin
        p = $urandom % nnz;
        colidx_q[p] = cols + $urandom % 3;
        want_code = StatusBadColidx;
        want_addr = src_colidx + 4 * p;
      end
      default: begin
        // repeat the previous index of a row with at least two entries
        do row = $urandom % rows; while (rowptr_q[row+1] - rowptr_q[row] < 2);
        p = rowptr_q[row] + 1 + $urandom % (rowptr_q[row+1] - rowptr_q[row] - 1);
        colidx_q[p] = colidx_q[p-1];
        want_code = StatusBadColidx;
        want_addr = src_colidx + 4 * p;
      end
    endcase
    load_memory();
    void'(build_expected());
    start_command(dtype);
    wait_command(0, cycles);
    if (!err_seen || err_got.code != want_code || err_got.addr != want_addr) begin
      $display("ERROR: %s: error %0d at %h, expected %0d at %h (seen %0d)", name, err_got.code,
               err_got.addr, want_code, want_addr, err_seen);
      errors++;
    end
    $display("case %s done in %0d cycles", name, cycles);
  endtask

  // a read error response stops the unit until the kill
  task automatic run_read_error(string name);
    longint unsigned cycles;
    esize = 4;
    pick_bases();
    make_matrix(40, 64, 12, 5, 0);
    load_memory();
    cap = 64'hFFFF_FFFF;
    void'(build_expected());
    bad_beat = beat_of(src_values + esize * (nnz / 2));
    bad_beat_on = 1;
    start_command(TypeFp32);
    wait_command(0, cycles);
    bad_beat_on = 0;
    if (!saw_rsp_err || err_seen) begin
      $display("ERROR: %s: response error seen %0d, unit error %0d", name, saw_rsp_err, err_seen);
      errors++;
    end
    $display("case %s done in %0d cycles", name, cycles);
  endtask

  // abort in mid-command, then the same unit must convert cleanly
  task automatic run_abort(string name, int unsigned after);
    longint unsigned cycles;
    esize = 2;
    pick_bases();
    make_matrix(61, 90, 20, 5, 0);
    load_memory();
    cap = 64'hFFFF_FFFF;
    void'(build_expected());
    start_command(TypeBf16);
    wait_command(after, cycles);
    if (err_seen) begin
      $display("ERROR: %s: error event on an abort", name);
      errors++;
    end
    $display("case %s killed after %0d cycles", name, cycles);
  endtask

  task automatic run_reset(string name, int unsigned after);
    esize = 4;
    pick_bases();
    make_matrix(61, 90, 20, 5, 0);
    load_memory();
    cap = 64'hFFFF_FFFF;
    void'(build_expected());
    start_command(TypeFp32);
    repeat (after) @(posedge clk);
    rst_n <= 1'b0;
    repeat (3) @(posedge clk);
    rst_n <= 1'b1;
    // the command processor leaves reset with the unit, after the same reset stage
    repeat (UnitResetStages) @(posedge clk);
    @(posedge clk);
    if (!idle) begin
      $display("ERROR: %s: not idle after reset", name);
      errors++;
    end
    $display("case %s reset after %0d cycles", name, after);
  endtask

  // a start of another command, or of the other direction, leaves this direction idle
  task automatic run_other(string name, irz_opcode_e opcode, logic [31:0] flags);
    cmd = '0;
    cmd.desc.opcode = opcode;
    cmd.desc.flags = flags;
    @(posedge clk);
    cmd_start <= 1'b1;
    @(posedge clk);
    cmd_start <= 1'b0;
    repeat (20) begin
      @(posedge clk);
      if (rd_req_valid != '0 || wr_valid != '0 || err_valid) begin
        $display("ERROR: %s: traffic after the start of opcode %0d flags %h", name, opcode, flags);
        errors++;
        break;
      end
    end
    $display("case %s checked", name);
  endtask

  // the figure of merit: nonzeros per cycle from start to idle
  task automatic run_perf(string name, irz_dtype_e dtype, int unsigned n, int unsigned density_ppm,
                          real target);
    longint unsigned blocks;
    longint unsigned cycles;
    real rate;
    esize = elem_size(dtype);
    pick_bases();
    make_random(n, n, density_ppm);
    load_memory();
    cap = 64'hFFFF_FFFF;
    blocks = build_expected();
    start_command(dtype);
    wait_command(0, cycles);
    check_result(blocks, name);
    rate = real'(nnz) / real'(cycles);
    $display("PERF %s nnz=%0d blocks=%0d cycles=%0d nnz_per_cycle=%.3f tail=%0d", name, nnz,
             blocks, cycles, rate, tail_cycles);
    if (target > 0.0 && rate < target) begin
      $display("ERROR: %s: %.3f nonzeros per cycle, required %.2f", name, rate, target);
      errors++;
    end
  endtask

  task automatic run_mixed(int unsigned count_cases);
    irz_dtype_e types[4] = '{TypeFp64, TypeFp32, TypeBf16, TypeInt8};
    for (int unsigned i = 0; i < count_cases; i++) begin
      irz_dtype_e  dtype = types[$urandom%4];
      int unsigned m = 1 + $urandom % 70;
      int unsigned k = 1 + $urandom % 90;
      run_case($sformatf("mixed%0d", i), dtype, m, k, $urandom % 24, $urandom % 40, 0, chance(25
               ) ? -int'($urandom % 10) : 0);
    end
  endtask

  initial begin
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("test=%s", test)) test = "types";
    if (!$value$plusargs("latency=%d", latency)) latency = 300;
    if (!$value$plusargs("jitter=%d", jitter)) jitter = 100;
    if (!$value$plusargs("req_rate=%d", req_rate)) req_rate = 100;
    if (!$value$plusargs("rsp_rate=%d", rsp_rate)) rsp_rate = 100;
    if (!$value$plusargs("wr_rate=%d", wr_rate)) wr_rate = 100;
    void'($urandom(seed));
    errors = 0;
    read_errors = 0;
    write_errors = 0;
    event_errors = 0;
    cycle_count = 0;
    bad_beat_on = 0;
    // start high so the first reset is an edge that the asynchronous flops see
    rst_n = 1'b1;
    cmd_start = 1'b0;
    kill = 1'b0;
    cmd = '0;
    #1;
    rst_n = 1'b0;
    repeat (3) @(posedge clk);
    rst_n <= 1'b1;
    repeat (UnitResetStages + 2) @(posedge clk);

    case (test)
      "types": begin
        run_case("fp64", TypeFp64, 37, 29, 12, 10, 0, 0);
        run_case("fp32", TypeFp32, 37, 29, 12, 10, 0, 0);
        run_case("bf16", TypeBf16, 37, 29, 12, 10, 0, 0);
        run_case("int8", TypeInt8, 37, 29, 12, 10, 0, 0);
        run_case("one", TypeFp32, 1, 1, 1, 0, 0, 0);
        run_case("dense_fp32", TypeFp32, 9, 7, 7, 0, 0, 0);
        run_case("dense_int8", TypeInt8, 13, 11, 11, 0, 0, 0);
        run_case("dense_fp64", TypeFp64, 8, 8, 8, 0, 0, 0);
        run_other("other_opcode", OpSpmv, 32'h0);
        run_case("after_other", TypeFp32, 21, 30, 8, 10, 0, 0);
      end
      "edges": begin
        run_case("empty", TypeFp32, 19, 33, 0, 100, 0, 0);
        run_case("empty_blockrows", TypeBf16, 66, 40, 10, 70, 0, 0);
        run_case("near_2_31", TypeFp32, 14, 32'h8000_0000, 6, 10, 32'h7FFF_FF00, 0);
        run_case("near_2_31_odd", TypeInt8, 7, 32'h7FFF_FFFD, 9, 0, 32'h7FFF_FFF0, 0);
        run_case("long_rows", TypeFp64, 6, 2000, 700, 0, 0, 0);
        // one block per entry with reads far ahead of the merge, the longest tail after the last read
        run_case("merge_bound_int8", TypeInt8, 4, 32'h8000_0000, 3000, 0, 0, 0);
        run_case("merge_bound_fp64", TypeFp64, 4, 32'h8000_0000, 3000, 0, 0, 0);
        run_case("cap_short", TypeFp32, 50, 60, 10, 10, 0, -7);
        run_case("cap_zero", TypeInt8, 50, 60, 10, 10, 0, -100000);
        run_case("cap_one_short_fp64", TypeFp64, 30, 30, 8, 10, 0, -1);
        run_case("cap_exact_bf16", TypeBf16, 30, 30, 8, 10, 0, 0);
      end
      "stalls": run_mixed(24);
      "errors": begin
        for (int unsigned kind = 0; kind < 5; kind++) begin
          run_error($sformatf("error%0d", kind), TypeFp32, kind);
          run_case($sformatf("after_error%0d", kind), TypeInt8, 21, 30, 8, 10, 0, 0);
        end
        run_read_error("read_error");
        run_case("after_read_error", TypeFp32, 21, 30, 8, 10, 0, 0);
        run_abort("abort_early", 5);
        run_abort("abort_mid", 600);
        run_case("after_abort", TypeFp64, 21, 30, 8, 10, 0, 0);
        run_reset("reset_mid", 500);
        run_case("after_reset", TypeBf16, 21, 30, 8, 10, 0, 0);
      end
      "perf_fp32": run_perf("convert_fp32", TypeFp32, 8192, 5000, 1.0);
      "perf_fp64": run_perf("convert_fp64", TypeFp64, 8192, 5000, 0.0);
      default: begin
        $display("ERROR: unknown test %s", test);
        errors++;
      end
    endcase

    errors += read_errors + write_errors + event_errors;
    if (errors == 0) $display("PASS");
    else $display("FAIL: %0d errors", errors);
    $finish;
  end

endmodule
