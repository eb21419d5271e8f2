module spmm_out_tb;

  import irz_pkg::*;

  typedef logic [AccBlockW-1:0] block_t;
  typedef logic [AxiStrbW-1:0] mask_t;

  typedef struct {
    axi_addr_t addr;
    int beats;
    longint due;
    bit err;
  } burst_t;

  logic   clk;
  logic   rst_n;
  longint cycle;

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  initial cycle = 0;

  always @(posedge clk) cycle <= cycle + 1;

  // cycle watchdog, far above the longest case
  localparam longint WatchdogCycles = 2_000_000;
  always @(posedge clk) begin
    if (cycle > WatchdogCycles) $fatal(1, "tb: watchdog after %0d cycles", cycle);
  end

  // dut
  logic cmd_start;
  irz_cmd_t cmd;
  logic kill;
  logic idle;
  logic flag_invalid;
  logic flag_overflow;
  logic cblk_valid;
  logic cblk_ready;
  irz_gemm_cblk_t cblk;
  logic rd_req_valid;
  logic rd_req_ready;
  irz_rd_req_t rd_req;
  logic rd_rsp_valid;
  logic rd_rsp_ready;
  irz_rd_rsp_t rd_rsp;
  logic wr_valid;
  logic wr_ready;
  irz_wr_beat_t wr;

  logic busy;
  logic row_ready;
  irz_spmv_rowvec_t no_row;

  assign idle = !busy;
  assign no_row = '0;

  irz_scale u_dut (
      .clk_i          (clk),
      .rst_ni         (rst_n),
      .cmd_start_i    (cmd_start),
      .cmd_i          (cmd),
      .kill_i         (kill),
      .busy_o         (busy),
      .flag_invalid_o (flag_invalid),
      .flag_overflow_o(flag_overflow),
      .row_valid_i    (1'b0),
      .row_ready_o    (row_ready),
      .row_i          (no_row),
      .cblk_valid_i   (cblk_valid),
      .cblk_ready_o   (cblk_ready),
      .cblk_i         (cblk),
      .rd_req_valid_o (rd_req_valid),
      .rd_req_ready_i (rd_req_ready),
      .rd_req_o       (rd_req),
      .rd_rsp_valid_i (rd_rsp_valid),
      .rd_rsp_ready_o (rd_rsp_ready),
      .rd_rsp_i       (rd_rsp),
      .wr_valid_o     (wr_valid),
      .wr_ready_i     (wr_ready),
      .wr_o           (wr)
  );

  // case
  string case_name;
  int dtype;
  int m;
  int n;
  longint unsigned ldc;
  axi_addr_t base;
  logic [63:0] alpha;
  logic [63:0] beta;
  bit want_invalid;
  bit want_overflow;
  int o;
  bit beta_zero;
  axi_data_t init_mem[axi_addr_t];
  axi_data_t exp_mem[axi_addr_t];
  irz_gemm_cblk_t records[$];
  int blocks;

  // memory and its bookkeeping
  axi_data_t mem[axi_addr_t];
  mask_t read_mask[axi_addr_t];
  mask_t write_mask[axi_addr_t];

  // stimulus knobs
  int cblk_pct;
  int wr_pct;
  int rd_pct;
  int rsp_pct;
  int latency;
  int jitter;
  int error_burst;

  int errors;
  int rd_errors;
  int wr_errors;
  int reset_errors;
  bit killed;

  // measurements
  longint first_cblk;
  longint last_cblk;
  longint cblk_count;
  longint last_write;
  longint started;
  longint write_beats;
  longint read_beats;
  longint read_bursts;
  int max_burst;

  task automatic load_case(string path);
    int fd;
    string kind;
    int code;
    records.delete();
    init_mem.delete();
    exp_mem.delete();
    blocks = 0;
    fd = $fopen(path, "r");
    if (fd == 0) $fatal(1, "cannot open %s", path);
    while (!$feof(
        fd
    )) begin
      code = $fscanf(fd, "%s", kind);
      if (code != 1) break;
      if (kind == "case") begin
        int inv;
        int ovf;
        code = $fscanf(
            fd,
            "%s %d %d %d %d %h %h %h %d %d",
            case_name,
            dtype,
            m,
            n,
            ldc,
            base,
            alpha,
            beta,
            inv,
            ovf
        );
        want_invalid = inv[0];
        want_overflow = ovf[0];
      end else if (kind == "init" || kind == "exp") begin
        axi_addr_t addr;
        axi_data_t data;
        code = $fscanf(fd, "%h %h", addr, data);
        if (kind == "init") init_mem[addr] = data;
        else exp_mem[addr] = data;
      end else if (kind == "blk") begin
        int row;
        int col;
        block_t sum;
        irz_gemm_cblk_t r;
        code = $fscanf(fd, "%d %d %h", row, col, sum);
        if (records.size() != 0 && int'(records[$].row) != row && records[$].block) begin
          r = '0;
          r.row = records[$].row;
          r.row_end = 1'b1;
          records.push_back(r);
        end
        r = '0;
        r.row = BlkDimW'(row);
        r.col = BlkDimW'(col);
        r.sum = sum;
        r.block = 1'b1;
        records.push_back(r);
        blocks++;
      end
    end
    $fclose(fd);
    if (records.size() != 0) begin
      irz_gemm_cblk_t r;
      r = '0;
      r.row = records[$].row;
      r.row_end = 1'b1;
      records.push_back(r);
    end
    o = (dtype == 0) ? 8 : 4;
    case (dtype)
      0: beta_zero = (beta[62:0] == 0);
      3: beta_zero = (beta[31:0] == 0);
      default: beta_zero = (beta[30:0] == 0);
    endcase
    $display("spmm_out_tb: case %s type %0d m %0d n %0d ldc %0d C %h, %0d blocks, %0d beats",
             case_name, dtype, m, n, ldc, base, blocks, init_mem.size());
  endtask

  function automatic irz_cmd_t make_cmd();
    irz_cmd_t c;
    c = '0;
    c.desc.opcode = 8'(OpSpmm);
    c.desc.dtype = 4'(dtype);
    c.desc.m = 32'(m);
    c.desc.n = 32'(n);
    c.desc.ldc = 32'(ldc);
    c.desc.ldb = 32'(n);
    c.desc.c_rowptr = base;
    c.desc.b_values = alpha;
    c.desc.b_nnz = beta;
    c.mb = blocks_of(32'(m));
    c.nb = blocks_of(32'(n));
    c.region[0].valid = 1'b1;
    c.region[0].base = base;
    c.region[0].limit = base + axi_addr_t'(((longint'(m) - 1) * longint'(ldc) + n) * o) - 1;
    return c;
  endfunction

  // C blocks in order with random gaps
  int rec_index;
  bit feeding;

  always @(posedge clk) begin
    if (!rst_n) begin
      cblk_valid <= 1'b0;
    end else begin
      if (cblk_valid && cblk_ready) begin
        if (cblk_count == 0) first_cblk = cycle;
        last_cblk = cycle;
        cblk_count++;
        rec_index++;
      end
      if (kill || !feeding || rec_index >= records.size()) begin
        cblk_valid <= 1'b0;
      end else if (!(cblk_valid && !cblk_ready)) begin
        if ($urandom_range(99) < cblk_pct) begin
          cblk_valid <= 1'b1;
          cblk <= records[rec_index];
        end else begin
          cblk_valid <= 1'b0;
        end
      end
    end
  end

  // old C reads, answered in order after a latency with jitter
  burst_t pending[$];
  longint last_due;
  int beat_in_burst;

  always @(posedge clk) begin
    if (!rst_n) begin
      rd_req_ready <= 1'b0;
      rd_rsp_valid <= 1'b0;
      pending.delete();
      beat_in_burst = 0;
    end else begin
      if (rd_req_valid && rd_req_ready) begin
        burst_t b;
        axi_addr_t first;
        if (beta_zero) begin
          $error("tb: old C read with beta zero");
          rd_errors++;
        end
        if (rd_req.addr[5:0] != 0 || int'(rd_req.addr[7:6]) + int'(rd_req.len) > 3) begin
          $error("tb: read %h len %0d is not aligned or crosses a granule", rd_req.addr,
                 rd_req.len);
          rd_errors++;
        end
        b.addr  = rd_req.addr;
        b.beats = int'(rd_req.len) + 1;
        b.due   = cycle + latency + $urandom_range(jitter);
        if (b.due < last_due) b.due = last_due;
        last_due = b.due;
        read_bursts++;
        b.err = (error_burst != 0) && (read_bursts == error_burst);
        if (b.beats > max_burst) max_burst = b.beats;
        pending.push_back(b);
      end
      if (rd_rsp_valid && rd_rsp_ready) begin
        beat_in_burst++;
        read_beats++;
        if (beat_in_burst == pending[0].beats) begin
          void'(pending.pop_front());
          beat_in_burst = 0;
        end
      end
      if (kill) begin
        pending.delete();
        beat_in_burst = 0;
      end
      rd_req_ready <= !kill && ($urandom_range(99) < rd_pct);
      if (pending.size() != 0 && pending[0].due <= cycle && !kill && $urandom_range(
              99
          ) < rsp_pct) begin
        axi_addr_t addr;
        addr = pending[0].addr + axi_addr_t'(64 * beat_in_burst);
        rd_rsp_valid <= 1'b1;
        rd_rsp.last  <= (beat_in_burst == pending[0].beats - 1);
        rd_rsp.err   <= pending[0].err;
        if (mem.exists(addr)) begin
          rd_rsp.data <= mem[addr];
          read_mask[addr] = '1;
        end else begin
          $error("tb: read of %h outside the C image", addr);
          rd_errors++;
          rd_rsp.data <= 'x;
        end
      end else begin
        rd_rsp_valid <= 1'b0;
      end
    end
  end

  // C writes
  always @(posedge clk) begin
    if (!rst_n) begin
      wr_ready <= 1'b0;
    end else begin
      if (wr_valid && wr_ready) begin
        axi_addr_t addr;
        addr = wr.addr;
        write_beats++;
        last_write = cycle;
        if (wr.len != 0 || !wr.last || wr.region != RegionOut0 || wr.strb == 0 ||
            addr[5:0] != 0) begin
          $error("tb: bad write beat %h len %0d last %0b region %0d strb %h", addr, wr.len,
                 wr.last, wr.region, wr.strb);
          wr_errors++;
        end
        if (!mem.exists(addr)) begin
          $error("tb: write of %h outside the C image", addr);
          wr_errors++;
        end else begin
          mask_t seen;
          seen = write_mask.exists(addr) ? write_mask[addr] : '0;
          if ((seen & wr.strb) != 0) begin
            $error("tb: bytes %h of %h written twice", seen & wr.strb, addr);
            wr_errors++;
          end
          if (!beta_zero && !killed) begin
            mask_t got;
            got = read_mask.exists(addr) ? read_mask[addr] : '0;
            if ((wr.strb & ~got) != 0) begin
              $error("tb: bytes %h of %h written before they were read", wr.strb & ~got, addr);
              wr_errors++;
            end
          end
          write_mask[addr] = seen | wr.strb;
          for (int b = 0; b < AxiStrbW; b++) begin
            if (wr.strb[b]) mem[addr][8*b+:8] = wr.data[8*b+:8];
          end
        end
      end
      wr_ready <= !kill && ($urandom_range(99) < wr_pct);
    end
  end

  // every valid and ready output is low in reset
  always @(posedge clk) begin
    if (!rst_n && (cblk_ready || rd_req_valid || rd_rsp_ready || wr_valid)) begin
      $error("tb: output active in reset");
      reset_errors++;
    end
  end

  task automatic reset_memory();
    mem = init_mem;
    read_mask.delete();
    write_mask.delete();
  endtask

  task automatic start_command();
    cmd <= make_cmd();
    cmd_start <= 1'b1;
    @(posedge clk);
    cmd_start <= 1'b0;
    started = cycle;
    rec_index = 0;
    cblk_count = 0;
    write_beats = 0;
    read_beats = 0;
    read_bursts = 0;
    max_burst = 0;
    last_due = 0;
    feeding = 1'b1;
    @(posedge clk);
    if (idle) begin
      $error("tb: idle the cycle after start");
      errors++;
    end
  endtask

  task automatic wait_done(longint limit);
    longint start;
    start = cycle;
    while (rec_index < records.size() || !idle) begin
      @(posedge clk);
      if (cycle - start > limit) begin
        $error("tb: no end after %0d cycles, %0d of %0d records taken, idle %0b", limit, rec_index,
               records.size(), idle);
        errors++;
        return;
      end
    end
    feeding = 1'b0;
  endtask

  task automatic check_result();
    int bad;
    bad = 0;
    foreach (exp_mem[addr]) begin
      if (mem[addr] !== exp_mem[addr]) begin
        if (bad < 8) begin
          $error("tb: beat %h is %h, expected %h", addr, mem[addr], exp_mem[addr]);
        end
        bad++;
      end
    end
    errors += bad;
    if (flag_invalid !== want_invalid || flag_overflow !== want_overflow) begin
      $error("tb: flags invalid %0b overflow %0b, expected %0b %0b", flag_invalid, flag_overflow,
             want_invalid, want_overflow);
      errors++;
    end
    if (pending.size() != 0) begin
      $error("tb: %0d reads still outstanding", pending.size());
      errors++;
    end
  endtask

  task automatic run_full(longint limit);
    reset_memory();
    start_command();
    wait_done(limit);
    repeat (5) @(posedge clk);
    check_result();
  endtask

  // stop in mid-command, then run the case again from its old image
  task automatic run_kill(int after);
    reset_memory();
    start_command();
    while (rec_index < after) @(posedge clk);
    repeat ($urandom_range(20)) @(posedge clk);
    kill <= 1'b1;
    killed  = 1'b1;
    feeding = 1'b0;
    @(posedge clk);
    repeat (3) @(posedge clk);
    if (!idle) begin
      $error("tb: not idle three cycles into kill");
      errors++;
    end
    kill <= 1'b0;
    @(posedge clk);
    killed = 1'b0;
    run_full(200000);
  endtask

  task automatic run_reset(int after);
    reset_memory();
    start_command();
    while (rec_index < after) @(posedge clk);
    rst_n <= 1'b0;
    killed  = 1'b1;
    feeding = 1'b0;
    repeat (4) @(posedge clk);
    rst_n <= 1'b1;
    killed = 1'b0;
    reset_memory();
    // a command in the first cycle out of reset
    start_command();
    wait_done(200000);
    repeat (5) @(posedge clk);
    check_result();
  endtask

  initial begin
    string path;
    string mode;
    string cases_dir;
    int seed;
    int min_rate;
    real rate;
    errors = 0;
    rd_errors = 0;
    wr_errors = 0;
    reset_errors = 0;
    killed = 1'b0;
    feeding = 1'b0;
    rec_index = 0;
    cblk_count = 0;
    // a real falling edge, so the asynchronous reset is seen whatever the initial state
    rst_n = 1'b1;
    #1 rst_n = 1'b0;
    cmd_start = 1'b0;
    kill = 1'b0;
    cmd = '0;
    cblk = '0;
    rd_rsp = '0;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    if (!$value$plusargs("cases=%s", cases_dir)) cases_dir = "dv/tests/cases/spmm_out";
    if (!$value$plusargs("case=%s", path)) path = "fp32_beta0";
    if (!$value$plusargs("mode=%s", mode)) mode = "normal";
    if (!$value$plusargs("cblk=%d", cblk_pct)) cblk_pct = 100;
    if (!$value$plusargs("wr_ready=%d", wr_pct)) wr_pct = 100;
    if (!$value$plusargs("rd_ready=%d", rd_pct)) rd_pct = 100;
    if (!$value$plusargs("rsp=%d", rsp_pct)) rsp_pct = 100;
    if (!$value$plusargs("latency=%d", latency)) latency = 300;
    if (!$value$plusargs("jitter=%d", jitter)) jitter = 100;
    if (!$value$plusargs("error_burst=%d", error_burst)) error_burst = 0;
    if (!$value$plusargs("min_rate=%d", min_rate)) min_rate = 0;
    load_case({cases_dir, "/", path, ".txt"});
    repeat (3) @(posedge clk);
    rst_n <= 1'b1;
    repeat (2) @(posedge clk);

    case (mode)
      "kill":  run_kill(records.size() / 3);
      "reset": run_reset(records.size() / 2);
      "error": begin
        if (error_burst == 0) error_burst = 3;
        reset_memory();
        start_command();
        while (read_bursts < error_burst + 2 && rec_index < records.size()) @(posedge clk);
        repeat (50) @(posedge clk);
        kill <= 1'b1;
        killed  = 1'b1;
        feeding = 1'b0;
        repeat (4) @(posedge clk);
        if (!idle) begin
          $error("tb: not idle after kill following a read error");
          errors++;
        end
        kill <= 1'b0;
        @(posedge clk);
        killed = 1'b0;
        error_burst = 0;
        run_full(200000);
      end
      default: run_full(200000);
    endcase

    rate = real'(cblk_count) / real'(last_cblk - first_cblk + 1);
    $display("spmm_out_tb: %0d records (%0d blocks) in %0d cycles, %0.3f records per cycle",
             cblk_count, blocks, last_cblk - first_cblk + 1, rate);
    $display("spmm_out_tb: %0d write beats, last %0d cycles after the first record", write_beats,
             last_write - first_cblk);
    $display("spmm_out_tb: %0d cycles from start to the last write", last_write - started);
    $display("spmm_out_tb: %0d old C beats in %0d bursts, longest burst %0d beats", read_beats,
             read_bursts, max_burst);
    if (min_rate != 0 && rate * 100.0 < real'(min_rate)) begin
      $error("tb: %0.3f records per cycle is below %0d%%", rate, min_rate);
      errors++;
    end
    errors += rd_errors + wr_errors + reset_errors;
    if (errors == 0) begin
      $display("spmm_out_tb: %s %s PASS", case_name, mode);
    end else begin
      $display("spmm_out_tb: %s %s FAIL, %0d errors", case_name, mode, errors);
    end
    $finish;
  end

endmodule
