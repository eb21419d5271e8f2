module convert_csr_tb;

  import irz_pkg::*;
  import convert_csr_tb_pkg::*;

  typedef enum int {
    FaultNone,
    FaultRowptr,
    FaultColidx,
    FaultRead,
    FaultKill,
    FaultReset
  } fault_e;

  typedef struct {
    irz_dtype_e  dtype;
    int unsigned m;
    int unsigned k;
    int unsigned max_blocks;
    int unsigned zero_percent;
    int unsigned cap_mode;
    bit          far;
    bit          high_addr;
    int unsigned empty_percent;
    bit          full;
    fault_e      fault;
  } case_t;

  logic                   clk;
  logic                   rst_n;
  logic                   cmd_start;
  irz_cmd_t               cmd;
  logic                   kill;
  logic                   idle;
  logic                   err_valid;
  irz_err_t               err;
  logic            [ 1:0] rd_req_valid;
  logic            [ 1:0] rd_req_ready;
  irz_rd_req_t            rd_req         [2];
  logic            [ 1:0] rd_rsp_valid;
  logic            [ 1:0] rd_rsp_ready;
  irz_rd_rsp_t            rd_rsp         [2];
  logic            [ 1:0] wr_valid;
  logic            [ 1:0] wr_ready;
  irz_wr_beat_t           wr             [2];
  logic            [63:0] count;
  logic                   cap_overflow;

  longint unsigned        watchdog;
  string                  test;
  int unsigned            cases;
  int unsigned            seed;
  irz_err_t               seen_errors    [$];
  longint unsigned        total_cycles;
  longint unsigned        total_elements;
  longint unsigned        total_steps;
  irz_opcode_e            other_ops      [3] = '{OpConvert, OpSpmv, OpSpgemm};

  irz_convert_csr dut (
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

  for (genvar c = 0; c < 2; c++) begin : gen_rd
    convert_csr_tb_rd u_rd (
        .clk_i      (clk),
        .rst_ni     (rst_n),
        .kill_i     (kill),
        .req_valid_i(rd_req_valid[c]),
        .req_ready_o(rd_req_ready[c]),
        .req_i      (rd_req[c]),
        .rsp_valid_o(rd_rsp_valid[c]),
        .rsp_ready_i(rd_rsp_ready[c]),
        .rsp_o      (rd_rsp[c])
    );
  end

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  always @(posedge clk) begin
    tb_cycle <= tb_cycle + 1;
    if (tb_cycle > watchdog) begin
      $display("FAIL: watchdog after %0d cycles", tb_cycle);
      $finish;
    end
  end

  // nothing leaves or is accepted in reset
  always @(posedge clk) begin
    if (tb_cycle != 0 && !rst_n && (rd_req_valid != '0 || wr_valid != '0 || err_valid || rd_rsp_ready != '0)) begin
      fail("valid or ready output high in reset");
    end
  end

  always @(posedge clk) begin
    if (rst_n && err_valid) seen_errors.push_back(err);
  end

  // region of each output array
  function automatic bit in_region(int unsigned region, longint unsigned addr);
    longint unsigned e;
    e = elem_bytes(irz_dtype_e'(cmd.desc.dtype));
    case (region)
      0:
      return addr >= cmd.desc.c_rowptr && addr < cmd.desc.c_rowptr + 8 * (longint'(cmd.desc.m) + 1);
      1: return addr >= cmd.desc.c_colidx && addr < cmd.desc.c_colidx + 4 * cmd.desc.cap;
      2: return addr >= cmd.desc.c_values && addr < cmd.desc.c_values + e * cmd.desc.cap;
      default: return 1'b0;
    endcase
  endfunction

  // write sinks with random backpressure
  for (genvar p = 0; p < 2; p++) begin : gen_wr
    always @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        wr_ready[p] <= 1'b0;
      end else begin
        if (wr_valid[p] && wr_ready[p]) begin
          if (wr[p].len != 0 || !wr[p].last || wr[p].addr[5:0] != 0) begin
            fail($sformatf("bad beat shape at %h", wr[p].addr));
          end
          if (wr[p].addr[8] != p[0]) fail($sformatf("beat %h on write port %0d", wr[p].addr, p));
          if (wr[p].strb == '0) fail($sformatf("beat %h without strobes", wr[p].addr));
          for (int unsigned b = 0; b < 64; b++) begin
            if (wr[p].strb[b]) begin
              longint unsigned addr;
              addr = longint'(wr[p].addr) + b;
              if (!in_region(int'(wr[p].region), addr)) begin
                fail($sformatf("byte %h outside region %0d", addr, wr[p].region));
                break;
              end
              if (written.exists(addr)) fail($sformatf("byte %h written twice", addr));
              written[addr] = wr[p].data[8*b+:8];
            end
          end
        end
        wr_ready[p] <= !chance(tb_wr_stall);
      end
    end
  end

  // source matrix and expected output
  longint unsigned rowptr[$];
  int unsigned colidx[$];
  longint unsigned exp_rowptr[$];
  int unsigned exp_cols[$];
  logic [63:0] exp_vals[$];
  irz_err_t allowed[$];
  longint unsigned steps;

  function automatic void add_allowed(irz_status_e code, longint unsigned addr);
    irz_err_t item;
    item.code = code;
    item.addr = addr;
    allowed.push_back(item);
  endfunction

  // the error set of the reference model: row pointer checks, then index checks over the rows
  function automatic void model_errors(longint unsigned nnz, int unsigned mb, int unsigned kb);
    longint unsigned span;
    longint unsigned top;
    allowed.delete();
    if (rowptr[0] != 0) add_allowed(StatusBadRowptr, cmd.desc.a_rowptr);
    for (int unsigned i = 0; i < mb; i++) begin
      if (rowptr[i+1] < rowptr[i]) add_allowed(StatusBadRowptr, cmd.desc.a_rowptr + 8 * (i + 1));
    end
    if (rowptr[mb] != nnz) add_allowed(StatusBadRowptr, cmd.desc.a_rowptr + 8 * mb);
    top = 0;
    foreach (rowptr[i]) if (rowptr[i] > top) top = rowptr[i];
    span = (nnz < top) ? nnz : top;
    for (int unsigned i = 0; i < mb; i++) begin
      longint unsigned last;
      last = (rowptr[i+1] < span) ? rowptr[i+1] : span;
      for (longint unsigned q = rowptr[i]; q < last; q++) begin
        if (colidx[q] >= kb || (q > rowptr[i] && colidx[q] <= colidx[q-1])) begin
          add_allowed(StatusBadColidx, cmd.desc.a_colidx + 4 * q);
        end
      end
    end
  endfunction

  // after a reset fault the next command starts in the first cycle out of reset
  task automatic start_command();
    @(posedge clk);
    rst_n <= 1'b1;
    cmd_start <= 1'b1;
    @(posedge clk);
    cmd_start <= 1'b0;
  endtask

  task automatic kill_until_idle();
    int unsigned waited;
    kill <= 1'b1;
    waited = 0;
    @(posedge clk);
    while (!idle) begin
      @(posedge clk);
      waited++;
      if (waited > 8) begin
        fail("not idle 8 cycles into the kill");
        break;
      end
    end
    kill <= 1'b0;
    @(posedge clk);
  endtask

  task automatic run_case(case_t c);
    int unsigned mb;
    int unsigned kb;
    int unsigned e;
    longint unsigned nnz;
    longint unsigned cap;
    longint unsigned defined;
    longint unsigned start_cycle;
    longint unsigned base_hi;
    int unsigned stop_at;
    bit stopped;

    rowptr.delete();
    colidx.delete();
    exp_rowptr.delete();
    exp_cols.delete();
    exp_vals.delete();
    mem.delete();
    written.delete();
    seen_errors.delete();
    err_armed = 1'b0;
    err_sent = 1'b0;

    mb = (c.m + 3) / 4;
    kb = (c.k + 3) / 4;
    e = elem_bytes(c.dtype);
    base_hi = c.high_addr ? 64'hFFFF_FF00_0000_0000 : 64'h0;

    cmd = '0;
    cmd.desc.opcode = OpConvert;
    cmd.desc.dtype = c.dtype;
    cmd.desc.flags = 32'd1 << FlagToCsrBit;
    cmd.desc.m = c.m;
    cmd.desc.k = c.k;
    cmd.mb = BlkDimW'(mb);
    cmd.kb = BlkDimW'(kb);
    cmd.desc.a_rowptr = base_hi + 64'h1000_0000 + 8 * rand_range(0, 7);
    cmd.desc.a_colidx = base_hi + 64'h2000_0000 + 4 * rand_range(0, 15);
    cmd.desc.a_values = base_hi + 64'h3000_0000 + 64 * rand_range(0, 3);
    cmd.desc.c_rowptr = base_hi + 64'h4000_0000 + 8 * rand_range(0, 7);
    cmd.desc.c_colidx = base_hi + 64'h5000_0000 + 4 * rand_range(0, 15);
    cmd.desc.c_values = base_hi + 64'h6000_0000 + e * rand_range(0, 64 / e - 1);

    // block rows with sorted distinct block columns
    rowptr.push_back(0);
    for (int unsigned i = 0; i < mb; i++) begin
      int unsigned want;
      int unsigned window_first;
      int unsigned window;
      want   = chance(c.empty_percent) ? 0 : c.full ? kb : rand_range(0, c.max_blocks);
      window = c.far ? ((kb < 4 * want + 8) ? kb : 4 * want + 8) : kb;
      if (want > window) want = window;
      window_first = kb - window;
      for (int unsigned j = 0; j < window && want != 0; j++) begin
        if ($urandom % (window - j) < want) begin
          colidx.push_back(window_first + j);
          want--;
        end
      end
      rowptr.push_back(colidx.size());
    end
    nnz = colidx.size();
    cmd.desc.a_nnz = nnz;

    for (longint unsigned q = 0; q < nnz; q++) begin
      mem_put(cmd.desc.a_colidx + 4 * q, 64'(colidx[q]), 4);
      for (int unsigned x = 0; x < 16; x++) begin
        mem_put(cmd.desc.a_values + 16 * e * q + e * x, draw_elem(c.dtype, c.zero_percent), e);
      end
    end

    // expected output, element row by element row
    exp_rowptr.push_back(0);
    steps = 0;
    for (int unsigned i = 0; i < c.m; i++) begin
      int unsigned row = i / 4;
      int unsigned r = i % 4;
      for (longint unsigned q = rowptr[row]; q < rowptr[row+1]; q++) begin
        steps++;
        for (int unsigned x = 0; x < 4; x++) begin
          longint unsigned col = 4 * longint'(colidx[q]) + x;
          logic [63:0] value;
          if (col >= c.k) continue;
          value = mem_get(cmd.desc.a_values + 16 * e * q + e * (4 * r + x), e);
          if (is_zero(c.dtype, value)) continue;
          exp_cols.push_back(int'(col));
          exp_vals.push_back(value);
        end
      end
      exp_rowptr.push_back(exp_cols.size());
    end

    case (c.cap_mode)
      0: cap = exp_cols.size();
      1: cap = exp_cols.size() + rand_range(1, 40);
      2: cap = (exp_cols.size() == 0) ? 0 : exp_cols.size() - rand_range(1, exp_cols.size());
      default: cap = 0;
    endcase
    cmd.desc.cap = cap;

    // faults in the source arrays
    if (c.fault == FaultRowptr) begin
      int unsigned at = rand_range(0, mb);
      case ($urandom % 4)
        0: rowptr[0] = rand_range(1, 5);
        1:
        if (at > 0) rowptr[at] = (rowptr[at-1] == 0) ? 64'hFFFF_FFFF_0000_0000 : rowptr[at-1] - 1;
        else rowptr[mb] = nnz + 1;
        2: rowptr[mb] = nnz + rand_range(1, 3);
        default: rowptr[at] = nnz + rand_range(1, 1000);
      endcase
    end
    if (c.fault == FaultColidx && nnz != 0) begin
      longint unsigned at = $urandom % nnz;
      bit row_start = 1'b0;
      foreach (rowptr[i]) if (rowptr[i] == at) row_start = 1'b1;
      case ($urandom % 3)
        0: colidx[at] = kb + rand_range(0, 3);
        1: colidx[at] = 32'hFFFF_FFFF;
        default: colidx[at] = row_start ? kb : colidx[at-1];
      endcase
      mem_put(cmd.desc.a_colidx + 4 * at, 64'(colidx[at]), 4);
    end
    foreach (rowptr[i]) mem_put(cmd.desc.a_rowptr + 8 * i, rowptr[i], 8);
    model_errors(nnz, mb, kb);

    read_first[0] = cmd.desc.a_rowptr;
    read_last[0]  = cmd.desc.a_rowptr + 8 * (mb + 1) - 1;
    read_first[1] = cmd.desc.a_colidx;
    read_last[1]  = cmd.desc.a_colidx + 4 * nnz - 1;
    read_first[2] = cmd.desc.a_values;
    read_last[2]  = cmd.desc.a_values + 16 * e * nnz - 1;
    if (nnz == 0) begin
      read_first[1] = 1;
      read_last[1]  = 0;
      read_first[2] = 1;
      read_last[2]  = 0;
    end

    if (c.fault == FaultRead) begin
      int unsigned array = (nnz == 0) ? 0 : rand_range(0, 2);
      longint unsigned first_beat = read_first[array] & ~64'h3F;
      longint unsigned beats = ((read_last[array] & ~64'h3F) - first_beat) / 64 + 1;
      err_beat  = first_beat + 64 * ($urandom % beats);
      err_armed = 1'b1;
    end

    // run
    start_cycle = tb_cycle;
    start_command();
    stop_at = rand_range(3, 40 + 2 * int'(steps));
    stopped = 1'b0;
    while (1) begin
      @(posedge clk);
      if (idle) break;
      if (seen_errors.size() != 0 || err_sent) begin
        repeat (rand_range(1, 6)) @(posedge clk);
        if (idle) fail("idle after an error without a kill");
        kill_until_idle();
        stopped = 1'b1;
        break;
      end
      if (c.fault == FaultKill && tb_cycle - start_cycle >= stop_at) begin
        kill_until_idle();
        stopped = 1'b1;
        break;
      end
      if (c.fault == FaultReset && tb_cycle - start_cycle >= stop_at) begin
        rst_n <= 1'b0;
        repeat (3) @(posedge clk);
        stopped = 1'b1;
        break;
      end
    end

    // errors seen must be ones the reference model would report
    foreach (seen_errors[i]) begin
      bit found = 1'b0;
      foreach (allowed[j]) if (allowed[j] == seen_errors[i]) found = 1'b1;
      if (!found) begin
        fail(
            $sformatf(
            "error %0d at %h is not one the model reports", seen_errors[i].code, seen_errors[i].addr
            ));
      end
    end
    if ((c.fault == FaultRowptr || c.fault == FaultColidx) && allowed.size() != 0 &&
        seen_errors.size() == 0) begin
      fail("malformed source completed without an error");
    end
    if (allowed.size() == 0 && seen_errors.size() != 0) fail("error on a well-formed source");

    if (!stopped) begin
      total_cycles += tb_cycle - start_cycle;
      total_elements += exp_cols.size();
      total_steps += steps;
      if (count != exp_cols.size())
        fail($sformatf("count %0d, expected %0d", count, exp_cols.size()));
      if (cap_overflow != (exp_cols.size() > cap)) fail("cap overflow flag wrong");
      for (int unsigned i = 0; i <= c.m; i++) begin
        bit missing;
        longint unsigned got = out_get(cmd.desc.c_rowptr + 8 * i, 8, missing);
        if (missing || got != exp_rowptr[i]) begin
          fail($sformatf(
               "rowptr[%0d] = %h (missing %0d), expected %0d", i, got, missing, exp_rowptr[i]));
          break;
        end
      end
      defined = (cap < exp_cols.size()) ? cap : exp_cols.size();
      for (longint unsigned q = 0; q < defined; q++) begin
        bit missing;
        longint unsigned got = out_get(cmd.desc.c_colidx + 4 * q, 4, missing);
        logic [63:0] value = out_get(cmd.desc.c_values + e * q, e, missing);
        if (missing || got != exp_cols[q] || value != exp_vals[q]) begin
          fail($sformatf(
               "element %0d: column %0d value %h, expected %0d %h",
               q,
               got,
               value,
               exp_cols[q],
               exp_vals[q]
               ));
          break;
        end
      end
      if (written.size() != 8 * (c.m + 1) + (4 + e) * defined) begin
        fail($sformatf(
             "%0d bytes written, expected %0d", written.size(), 8 * (c.m + 1) + (4 + e) * defined));
      end
    end

    $display("case %s type=%0d m=%0d k=%0d nnzb=%0d elements=%0d cap=%0d fault=%s cycles=%0d", test,
             c.dtype, c.m, c.k, nnz, exp_cols.size(), cap, c.fault.name(), tb_cycle - start_cycle);
  endtask

  function automatic case_t draw_case(irz_dtype_e dtype);
    case_t c;
    c.dtype = dtype;
    c.m = rand_range(1, 70);
    c.k = rand_range(1, 90);
    c.max_blocks = rand_range(0, 8);
    c.zero_percent = rand_range(0, 60);
    c.cap_mode = chance(70) ? 0 : rand_range(1, 3);
    c.far = 1'b0;
    c.high_addr = chance(20);
    c.empty_percent = rand_range(0, 30);
    c.full = 1'b0;
    c.fault = FaultNone;
    return c;
  endfunction

  initial begin
    case_t c;
    int unsigned dtype;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("test=%s", test)) test = "random";
    if (!$value$plusargs("cases=%d", cases)) cases = 10;
    if (!$value$plusargs("dtype=%d", dtype)) dtype = 4;
    if (!$value$plusargs("watchdog=%d", watchdog)) watchdog = 2000000;
    void'($value$plusargs("lat_min=%d", tb_lat_min));
    void'($value$plusargs("lat_max=%d", tb_lat_max));
    void'($value$plusargs("req_stall=%d", tb_req_stall));
    void'($value$plusargs("rsp_stall=%d", tb_rsp_stall));
    void'($value$plusargs("wr_stall=%d", tb_wr_stall));
    void'($urandom(seed));
    total_cycles = 0;
    total_elements = 0;
    total_steps = 0;

    rst_n = 1'b0;
    cmd_start = 1'b0;
    kill = 1'b0;
    cmd = '0;
    repeat (3) @(posedge clk);
    rst_n <= 1'b1;
    repeat (2) @(posedge clk);

    // other commands leave the unit idle and silent
    foreach (other_ops[i]) begin
      cmd = '0;
      cmd.desc.opcode = other_ops[i];
      cmd.desc.flags = (other_ops[i] == OpConvert) ? 32'd0 : 32'd1 << FlagToCsrBit;
      cmd.desc.m = 8;
      cmd.desc.k = 8;
      cmd.mb = 2;
      cmd.kb = 2;
      start_command();
      repeat (10) begin
        @(posedge clk);
        if (!idle || rd_req_valid != '0 || wr_valid != '0 || err_valid) begin
          fail($sformatf("unit active for opcode %0d", other_ops[i]));
          break;
        end
      end
    end

    for (int unsigned n = 0; n < cases; n++) begin
      c = draw_case(irz_dtype_e'((dtype > 3) ? $urandom % 4 : dtype));
      case (test)
        "random": ;
        "edges": begin
          case (n % 6)
            0: begin
              c.k   = 32'h8000_0000 - rand_range(0, 3);
              c.far = 1'b1;
            end
            1: begin
              c.m = rand_range(1, 7);
              c.k = rand_range(1, 7);
              c.max_blocks = 2;
              c.zero_percent = 0;
            end
            2: c.empty_percent = 100;
            3: begin
              c.k = 32'h8000_0000;
              c.far = 1'b1;
              c.high_addr = 1'b1;
            end
            4: begin
              c.cap_mode = 3;
            end
            default: begin
              c.cap_mode = 2;
              c.empty_percent = 60;
            end
          endcase
        end
        "dense": begin
          c.m = rand_range(1, 24);
          c.k = rand_range(1, 24);
          c.full = 1'b1;
          c.empty_percent = 0;
          c.zero_percent = 0;
        end
        "long_rows": begin
          c.m = rand_range(1, 9);
          c.k = rand_range(1500, 2100);
          c.full = 1'b1;
          c.empty_percent = 10;
        end
        "bad_rowptr": c.fault = FaultRowptr;
        "bad_colidx": c.fault = FaultColidx;
        "read_error": c.fault = FaultRead;
        "kill": c.fault = FaultKill;
        "reset": c.fault = FaultReset;
        "perf": begin
          c.dtype = irz_dtype_e'((dtype > 3) ? TypeFp32 : dtype);
          c.m = 1024;
          c.k = 1024;
          c.max_blocks = 40;
          c.zero_percent = 90;
          c.cap_mode = 0;
          c.high_addr = 1'b0;
          c.empty_percent = 0;
        end
        default: $fatal(1, "unknown test %s", test);
      endcase
      run_case(c);
      // the case after a fault must find the unit clean
      if (c.fault != FaultNone) begin
        c.fault = FaultNone;
        run_case(c);
      end
    end

    if (total_cycles != 0) begin
      $display(
          "measured: %0d elements and %0d block passes in %0d cycles, %0.3f elements and %0.3f blocks per cycle",
          total_elements, total_steps, total_cycles, real'(total_elements) / real'(total_cycles),
          real'(total_steps) / real'(total_cycles));
    end
    if (tb_errors == 0) $display("PASS");
    else $display("FAIL: %0d errors", tb_errors);
    $finish;
  end

endmodule
