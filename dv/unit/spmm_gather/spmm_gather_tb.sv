module spmm_gather_tb;

  import irz_pkg::*;
  import spmm_gather_tb_pkg::*;

  localparam irz_cfg_t Cfg = IrzDefaultCfg;
  localparam int unsigned Timeout = 2_000_000;
  localparam longint unsigned DefaultWatchdog = 5_000_000;

  typedef struct {
    logic [RawBlockW-1:0] b;
    logic [RawBlockW-1:0] care;
    logic [BlkDimW-1:0]   col;
    logic [3:0]           kmask;
    logic                 last;
  } expect_t;

  logic                  clk;
  logic                  rst_n;
  logic                  cmd_start;
  irz_cmd_t              cmd;
  logic                  kill;
  logic                  idle;
  logic                  breq_valid;
  logic                  breq_ready;
  irz_spmm_breq_t        breq;
  logic            [3:0] rd_req_valid;
  logic            [3:0] rd_req_ready;
  irz_rd_req_t           rd_req           [4];
  logic            [3:0] rd_rsp_valid;
  logic            [3:0] rd_rsp_ready;
  irz_rd_rsp_t           rd_rsp           [4];
  logic                  bblk_valid;
  logic                  bblk_ready;
  irz_gemm_bblk_t        bblk;

  // knobs
  int unsigned           latency;
  int unsigned           jitter;
  int unsigned           req_stall;
  int unsigned           rsp_stall;
  int unsigned           in_stall;
  int unsigned           out_stall;
  int unsigned           quota;
  int                    err_beat         [4];
  geom_t                 geom;

  // reference and counters
  irz_spmm_breq_t        breq_q           [$];
  expect_t               expected         [$];
  longint unsigned       accepted_blocks;
  longint unsigned       received_blocks;
  longint unsigned       cycle;
  longint unsigned       first_breq_cycle;
  longint unsigned       first_bblk_cycle;
  longint unsigned       last_bblk_cycle;
  int unsigned           errors;
  longint unsigned       watchdog;
  logic                  err_taken;
  int unsigned           issued_after_err [4];
  int unsigned           bursts           [4];
  int unsigned           beats            [4];
  int unsigned           illegal          [4];
  logic            [3:0] err_sent;
  int                    returned         [4];

  // the reset falls before the first clock edge, so the asynchronous flops are cleared by it
  initial begin
    clk = 1'b0;
    #2;
    forever #1 clk = !clk;
  end

  // watchdog
  always @(posedge clk) begin
    if (cycle > watchdog) $fatal(1, "watchdog: no end after %0d cycles", cycle);
  end

  irz_spmm_gather #(
      .Cfg(Cfg)
  ) dut (
      .clk_i         (clk),
      .rst_ni        (rst_n),
      .cmd_start_i   (cmd_start),
      .cmd_i         (cmd),
      .kill_i        (kill),
      .idle_o        (idle),
      .breq_valid_i  (breq_valid),
      .breq_ready_o  (breq_ready),
      .breq_i        (breq),
      .rd_req_valid_o(rd_req_valid),
      .rd_req_ready_i(rd_req_ready),
      .rd_req_o      (rd_req),
      .rd_rsp_valid_i(rd_rsp_valid),
      .rd_rsp_ready_o(rd_rsp_ready),
      .rd_rsp_i      (rd_rsp),
      .bblk_valid_o  (bblk_valid),
      .bblk_ready_i  (bblk_ready),
      .bblk_o        (bblk)
  );

  for (genvar c = 0; c < 4; c++) begin : gen_mem
    spmm_gather_tb_rd u_mem (
        .clk_i      (clk),
        .rst_ni     (rst_n),
        .kill_i     (kill),
        .latency_i  (latency),
        .jitter_i   (jitter),
        .req_stall_i(req_stall),
        .rsp_stall_i(rsp_stall),
        .quota_i    (quota),
        .err_beat_i (err_beat[c]),
        .geom_i     (geom),
        .req_valid_i(rd_req_valid[c]),
        .req_ready_o(rd_req_ready[c]),
        .req_i      (rd_req[c]),
        .rsp_valid_o(rd_rsp_valid[c]),
        .rsp_ready_i(rd_rsp_ready[c]),
        .rsp_o      (rd_rsp[c]),
        .bursts_o   (bursts[c]),
        .beats_o    (beats[c]),
        .illegal_o  (illegal[c]),
        .err_sent_o (err_sent[c]),
        .returned_o (returned[c])
    );
  end

  // breq source
  always @(posedge clk) begin
    if (!rst_n || kill) begin
      breq_valid <= 1'b0;
    end else if (!breq_valid || breq_ready) begin
      if (breq_valid && breq_ready) begin
        accepted_blocks += breq.col_count;
        if (first_breq_cycle == 0) first_breq_cycle = cycle;
      end
      if (breq_q.size() != 0 && ($urandom % 100) >= in_stall) begin
        breq <= breq_q.pop_front();
        breq_valid <= 1'b1;
      end else begin
        breq_valid <= 1'b0;
      end
    end
  end

  // bblk sink and checks
  always @(posedge clk) begin
    cycle++;
    bblk_ready <= ($urandom % 100) >= out_stall;
    if (rst_n && !kill) begin
      if (idle && accepted_blocks > received_blocks) begin
        $display("ERROR idle with %0d blocks owed", accepted_blocks - received_blocks);
        errors++;
      end
      if (bblk_valid && bblk_ready) begin
        expect_t e;
        received_blocks++;
        if (first_bblk_cycle == 0) first_bblk_cycle = cycle;
        last_bblk_cycle = cycle;
        if (expected.size() == 0) begin
          $display("ERROR unexpected block col %0d", bblk.col);
          errors++;
        end else begin
          e = expected.pop_front();
          if (((bblk.b ^ e.b) & e.care) != '0 || bblk.col != e.col || bblk.kmask != e.kmask ||
              bblk.last != e.last) begin
            if (errors < 10) begin
              $display("ERROR block col %0d/%0d kmask %h/%h last %0d/%0d", bblk.col, e.col,
                       bblk.kmask, e.kmask, bblk.last, e.last);
              $display("  got  %h", bblk.b & e.care);
              $display("  want %h", e.b & e.care);
            end
            errors++;
          end
        end
      end
      for (int c = 0; c < 4; c++) begin
        if (err_taken && rd_req_valid[c] && rd_req_ready[c]) issued_after_err[c]++;
      end
      for (int c = 0; c < 4; c++) begin
        if (rd_rsp_valid[c] && rd_rsp_ready[c] && rd_rsp[c].err) err_taken = 1'b1;
      end
    end
  end

  // B(4k + kk, 4j + c) at position 4 kk + c, e bytes each
  function automatic expect_t reference(irz_spmm_breq_t r, longint unsigned j);
    expect_t e;
    e.b = '0;
    e.care = '1;
    e.col = BlkDimW'(j);
    e.kmask = r.kmask;
    e.last = (j == r.col_first + r.col_count - 1);
    for (int kk = 0; kk < 4; kk++) begin
      for (int c = 0; c < 4; c++) begin
        int unsigned pos = 4 * kk + c;
        longint unsigned row = 4 * longint'(r.k) + kk;
        longint unsigned col = 4 * j + c;
        for (int unsigned i = 0; i < geom.elem; i++) begin
          int unsigned bit_pos = 8 * (pos * geom.elem + i);
          if (!r.kmask[kk]) continue;
          if (col >= geom.cols) begin
            e.care[bit_pos+:8] = 8'h00;
          end else begin
            e.b[bit_pos+:8] = mem_byte(geom.base + geom.elem * (row * geom.ldb + col) + i);
          end
        end
      end
    end
    return e;
  endfunction

  task automatic push_breq(longint unsigned k, longint unsigned first, longint unsigned count);
    irz_spmm_breq_t r;
    r.k = BlkDimW'(k);
    r.col_first = BlkDimW'(first);
    r.col_count = (AccAddrW + 1)'(count);
    for (int kk = 0; kk < 4; kk++) r.kmask[kk] = (4 * k + kk) < geom.rows;
    breq_q.push_back(r);
    for (longint unsigned j = first; j < first + count; j++) expected.push_back(reference(r, j));
  endtask

  task automatic start_command(irz_dtype_e dtype, longint unsigned base, longint unsigned rows,
                               longint unsigned cols, longint unsigned ldb);
    geom.base = base;
    geom.rows = rows;
    geom.cols = cols;
    geom.ldb = ldb;
    geom.elem = elem_bytes_in(dtype);
    cmd = '0;
    cmd.desc.opcode = OpSpmm;
    cmd.desc.dtype = dtype;
    cmd.desc.k = 32'(rows);
    cmd.desc.n = 32'(cols);
    cmd.desc.ldb = 32'(ldb);
    cmd.desc.b_rowptr = base;
    cmd.kb = blocks_of(32'(rows));
    cmd.nb = blocks_of(32'(cols));
    accepted_blocks = 0;
    received_blocks = 0;
    first_breq_cycle = 0;
    first_bblk_cycle = 0;
    cmd_start <= 1'b1;
    @(posedge clk);
    cmd_start <= 1'b0;
  endtask

  // breqs of random k-groups over the passes of the matrix, as the source sends them
  task automatic random_breqs(int unsigned count, bit subranges);
    longint unsigned kb = (geom.rows + 3) / 4;
    longint unsigned nb = (geom.cols + 3) / 4;
    longint unsigned width = acc_half_blocks(Cfg, geom.elem == 8);
    for (int unsigned i = 0; i < count; i++) begin
      longint unsigned k = $urandom % kb;
      longint unsigned first;
      longint unsigned left;
      if (($urandom % 8) == 0) k = kb - 1;
      if (subranges) begin
        first = $urandom % nb;
        left  = nb - first;
        push_breq(k, first, 1 + ($urandom % ((left < width) ? left : width)));
      end else begin
        first = width * ($urandom % ((nb + width - 1) / width));
        left  = nb - first;
        push_breq(k, first, (left < width) ? left : width);
      end
    end
  endtask

  task automatic wait_done(string what);
    int unsigned waited = 0;
    while ((expected.size() != 0 || breq_q.size() != 0 || breq_valid || !idle) &&
           waited < Timeout) begin
      @(posedge clk);
      waited++;
    end
    if (waited >= Timeout) begin
      $display("ERROR %s: time-out with %0d blocks expected", what, expected.size());
      errors++;
    end
    repeat (4) @(posedge clk);
    $display("%s: %0d blocks checked", what, received_blocks);
    if (!idle) begin
      $display("ERROR %s: not idle after the last block", what);
      errors++;
    end
  endtask

  task automatic do_kill();
    int unsigned waited = 0;
    kill <= 1'b1;
    @(posedge clk);
    breq_q.delete();
    expected.delete();
    while (!idle && waited < 64) begin
      @(posedge clk);
      waited++;
    end
    if (!idle) begin
      $display("ERROR not idle 64 cycles into a kill");
      errors++;
    end
    repeat (3) @(posedge clk);
    kill <= 1'b0;
    @(posedge clk);
  endtask

  function automatic irz_dtype_e random_dtype();
    return irz_dtype_e'($urandom % 4);
  endfunction

  function automatic longint unsigned random_base();
    return {$urandom % 16, $urandom, 6'd0} & 64'h0000_3fff_ffff_ffc0;
  endfunction

  task automatic random_command(int unsigned breqs, longint unsigned max_cols, bit subranges);
    irz_dtype_e dtype = random_dtype();
    longint unsigned cols = 1 + ($urandom % max_cols);
    longint unsigned ldb = cols + ((($urandom % 3) == 0) ? 0 : ($urandom % 40));
    longint unsigned rows = 1 + ($urandom % 120);
    start_command(dtype, random_base(), rows, cols, ldb);
    $display("command type %0d k %0d n %0d ldb %0d", dtype, rows, cols, ldb);
    random_breqs(breqs, subranges);
  endtask

  // throughput against the memory model with no stalls
  task automatic rate_case(irz_dtype_e dtype, longint unsigned cols, longint unsigned ldb,
                           int unsigned breqs, real min_rate);
    longint unsigned blocks;
    real whole;
    real steady;
    start_command(dtype, 64'h0000_0040_0000_0000, 4 * breqs + 3, cols, ldb);
    for (int unsigned i = 0; i < breqs; i++) begin
      longint unsigned nb = (cols + 3) / 4;
      longint unsigned width = acc_half_blocks(Cfg, dtype == TypeFp64);
      for (longint unsigned first = 0; first < nb; first += width) begin
        push_breq(i, first, (nb - first < width) ? nb - first : width);
      end
    end
    blocks = expected.size();
    wait_done("rate");
    whole  = real'(blocks) / real'(last_bblk_cycle - first_breq_cycle + 1);
    steady = real'(blocks) / real'(last_bblk_cycle - first_bblk_cycle + 1);
    $display(
        "RATE type %0d n %0d ldb %0d blocks %0d: %.3f blocks per cycle from the first breq, %.3f from the first block",
        dtype, cols, ldb, blocks, whole, steady);
    if (steady < min_rate) begin
      $display("ERROR rate %.3f below %.3f", steady, min_rate);
      errors++;
    end
  endtask

  initial begin
    string test;
    int unsigned seed;
    int unsigned cmds;
    if (!$value$plusargs("test=%s", test)) test = "random";
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("watchdog=%d", watchdog)) watchdog = DefaultWatchdog;
    void'($urandom(seed));
    if (!$value$plusargs("latency=%d", latency)) latency = 300;
    if (!$value$plusargs("jitter=%d", jitter)) jitter = 100;
    if (!$value$plusargs("req_stall=%d", req_stall)) req_stall = 0;
    if (!$value$plusargs("rsp_stall=%d", rsp_stall)) rsp_stall = 0;
    if (!$value$plusargs("in_stall=%d", in_stall)) in_stall = 0;
    if (!$value$plusargs("out_stall=%d", out_stall)) out_stall = 0;
    if (!$value$plusargs("quota=%d", quota)) quota = rd_quota(Cfg, int'(RdBcache0));
    if (!$value$plusargs("cmds=%d", cmds)) cmds = 4;
    foreach (err_beat[c]) err_beat[c] = -1;
    geom = '{base: 0, ldb: 1, cols: 1, rows: 1, elem: 1};
    errors = 0;
    cycle = 0;
    err_taken = 1'b0;
    foreach (issued_after_err[c]) issued_after_err[c] = 0;
    accepted_blocks = 0;
    received_blocks = 0;
    cmd = '0;
    cmd_start = 1'b0;
    kill = 1'b0;
    rst_n = 1'b1;
    #1 rst_n = 1'b0;
    repeat (4) @(posedge clk);
    rst_n <= 1'b1;
    repeat (UnitResetStages) @(posedge clk);
    @(posedge clk);

    case (test)
      "random": begin
        for (int unsigned i = 0; i < cmds; i++) begin
          random_command(40, 600, i % 2);
          wait_done("random");
        end
      end

      "narrow": begin
        for (int unsigned i = 0; i < cmds; i++) begin
          random_command(300, 9, 0);
          wait_done("narrow");
        end
      end

      "wide": begin
        start_command(TypeFp32, random_base(), 9, 8190, 8200);
        random_breqs(3, 0);
        wait_done("wide fp32");
        start_command(TypeFp64, random_base(), 11, 4100, 4103);
        random_breqs(4, 0);
        wait_done("wide fp64");
        start_command(TypeBf16, random_base(), 6, 8193, 8193);
        random_breqs(4, 0);
        wait_done("wide bf16");
        start_command(TypeInt8, random_base(), 5, 9000, 9001);
        random_breqs(4, 0);
        wait_done("wide int8");
      end

      // indices near 2^31 and addresses far above 2^32
      "far": begin
        start_command(TypeFp64, 64'h0100_0000_0000_0000, 64'h7fff_fffd, 13, 64'h0fff_fff3);
        push_breq(64'h1fff_ffff, 0, 4);
        push_breq(64'h1fff_fffe, 1, 3);
        push_breq(0, 0, 4);
        push_breq(64'h1234_5678, 2, 2);
        wait_done("far fp64");
        start_command(TypeInt8, 64'h8000_0000_0000_0000, 64'h8000_0000, 5, 64'h7fff_ffff);
        push_breq(64'h1fff_ffff, 0, 2);
        push_breq(64'h0fff_ffff, 1, 1);
        wait_done("far int8");
      end

      "rate": begin
        irz_dtype_e dtype;
        int unsigned cols;
        int unsigned ldb;
        int unsigned breqs;
        real min_rate;
        if (!$value$plusargs("dtype=%d", dtype)) dtype = TypeFp32;
        if (!$value$plusargs("cols=%d", cols)) cols = 8192;
        if (!$value$plusargs("ldb=%d", ldb)) ldb = cols;
        if (!$value$plusargs("breqs=%d", breqs)) breqs = 8;
        if (!$value$plusargs("min_rate=%f", min_rate)) min_rate = 0.0;
        rate_case(dtype, cols, ldb, breqs, min_rate);
      end

      // an error response stops issue and assembly until the kill
      "error": begin
        for (int unsigned i = 0; i < cmds; i++) begin
          automatic int unsigned channel = $urandom % 4;
          random_command(40, 600, 0);
          err_taken = 1'b0;
          foreach (issued_after_err[c]) issued_after_err[c] = 0;
          err_beat[channel] = returned[channel] + int'($urandom % 20);
          while (!err_taken && expected.size() != 0) @(posedge clk);
          repeat (200) @(posedge clk);
          if (!err_taken) $display("error response on channel %0d not reached", channel);
          if (err_taken && idle) begin
            $display("ERROR idle after a read error, before the kill");
            errors++;
          end
          for (int c = 0; c < 4; c++) begin
            if (issued_after_err[c] > 1) begin
              $display("ERROR channel %0d issued %0d bursts after the error", c,
                       issued_after_err[c]);
              errors++;
            end
          end
          do_kill();
          err_beat[channel] = -1;
          err_taken = 1'b0;
          random_command(20, 300, 1);
          wait_done("after error");
        end
      end

      "kill": begin
        for (int unsigned i = 0; i < cmds; i++) begin
          random_command(60, 600, 1);
          repeat (200 + ($urandom % 2000)) @(posedge clk);
          do_kill();
          random_command(20, 300, 1);
          wait_done("after kill");
        end
      end

      "reset": begin
        for (int unsigned i = 0; i < cmds; i++) begin
          random_command(60, 600, 1);
          repeat (200 + ($urandom % 2000)) @(posedge clk);
          rst_n <= 1'b0;
          @(posedge clk);
          breq_q.delete();
          expected.delete();
          accepted_blocks = 0;
          received_blocks = 0;
          repeat (3) @(posedge clk);
          rst_n <= 1'b1;
          // the next command starts in the first cycle after the unit's reset stage releases
          repeat (UnitResetStages) @(posedge clk);
          random_command(20, 300, 1);
          wait_done("after reset");
        end
      end

      default: begin
        $display("ERROR unknown test %s", test);
        errors++;
      end
    endcase

    for (int c = 0; c < 4; c++) begin
      if (illegal[c] != 0) begin
        $display("ERROR channel %0d read %0d beats outside B", c, illegal[c]);
        errors++;
      end
    end
    $display("reads: bursts %0d %0d %0d %0d, beats %0d %0d %0d %0d", bursts[0], bursts[1],
             bursts[2], bursts[3], beats[0], beats[1], beats[2], beats[3]);
    if (errors == 0) $display("PASS %s", test);
    else $display("FAIL %s with %0d errors", test, errors);
    $finish;
  end

endmodule
