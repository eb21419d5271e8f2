module out_asm_tb;

  import irz_pkg::*;

  localparam longint unsigned WatchdogCycles = 2000000;
  localparam longint unsigned RowptrBase = 64'h0000_0001_0000_0008;
  localparam longint unsigned ColidxBase = 64'h0000_0002_0000_0004;
  localparam longint unsigned ValueBase = 64'h0000_0003_0000_0040;

  logic clk;
  logic rst_n;
  logic cmd_start;
  irz_cmd_t cmd;
  logic kill;
  logic idle;
  logic cblk_valid;
  logic cblk_ready;
  irz_gemm_cblk_t cblk;
  logic wr_valid;
  logic wr_ready;
  irz_wr_beat_t wr;
  logic [63:0] count;
  logic cap_overflow;

  longint unsigned cycle_count;
  int unsigned seed;
  int unsigned in_rate;
  int unsigned out_rate;
  int unsigned errors;
  logic [7:0] memory[longint unsigned];

  irz_out_asm dut (
      .clk_i         (clk),
      .rst_ni        (rst_n),
      .cmd_start_i   (cmd_start),
      .cmd_i         (cmd),
      .kill_i        (kill),
      .idle_o        (idle),
      .cblk_valid_i  (cblk_valid),
      .cblk_ready_o  (cblk_ready),
      .cblk_i        (cblk),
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

  // flops start from random values and reset may already be low at time zero, so the first clock
  // edge in reset is the one that clears the reset stage; assertions start after it
  initial begin
    $assertoff;
    repeat (2) @(posedge clk);
    $asserton;
  end

  always @(posedge clk) begin
    cycle_count <= cycle_count + 1;
    if (cycle_count > WatchdogCycles) $fatal(1, "watchdog: no end after %0d cycles", cycle_count);
  end

  function automatic bit chance(int unsigned percent);
    return ($urandom % 100) < percent;
  endfunction

  // write sink with random backpressure
  always @(posedge clk) begin
    if (wr_valid && wr_ready) begin
      if (wr.len != 0 || !wr.last || wr.addr[5:0] != 0) begin
        $display("ERROR: bad beat shape at %h", wr.addr);
        errors++;
      end
      for (int unsigned b = 0; b < BeatBytes; b++) begin
        if (wr.strb[b]) memory[wr.addr+b] = wr.data[8*b+:8];
      end
    end
    wr_ready <= chance(out_rate);
  end

  task automatic start_command(bit symbolic, bit wide, int unsigned rows, longint unsigned cap);
    cmd = '0;
    cmd.desc.opcode = symbolic ? OpSymbolic : OpSpgemm;
    cmd.desc.dtype = wide ? TypeFp64 : TypeFp32;
    cmd.desc.cap = cap;
    cmd.desc.c_rowptr = RowptrBase;
    cmd.desc.c_colidx = ColidxBase;
    cmd.desc.c_values = ValueBase;
    cmd.mb = BlkDimW'(rows);
    @(posedge clk);
    cmd_start <= 1'b1;
    @(posedge clk);
    cmd_start <= 1'b0;
  endtask

  task automatic send(irz_gemm_cblk_t record);
    if (!chance(in_rate)) begin
      cblk_valid <= 1'b0;
      do @(posedge clk); while (!chance(in_rate));
    end
    cblk_valid <= 1'b1;
    cblk <= record;
    forever begin
      @(negedge clk);
      if (cblk_ready) break;
    end
    @(posedge clk);
  endtask

  function automatic longint unsigned read_bytes(longint unsigned addr, int unsigned size);
    longint unsigned value = 0;
    for (int unsigned b = 0; b < size; b++) begin
      if (!memory.exists(addr + b)) return 64'hDEAD_DEAD_DEAD_DEAD;
      value |= longint'(memory[addr+b]) << (8 * b);
    end
    return value;
  endfunction

  task automatic run_case(bit symbolic, bit wide, int unsigned rows, int unsigned max_per_row,
                          int signed cap_delta, bit kill_midway);
    int unsigned per_row[$];
    int unsigned total;
    longint unsigned cap;
    longint unsigned pointer;
    int unsigned index;
    int unsigned element_bytes;
    logic [AccBlockW-1:0] sums[$];
    int unsigned cols[$];
    longint unsigned limit;

    memory.delete();
    total = 0;
    for (int unsigned r = 0; r < rows; r++) begin
      per_row.push_back($urandom % (max_per_row + 1));
      total += per_row[r];
    end
    cap = (int'(total) + cap_delta < 0) ? 0 : longint'(int'(total) + cap_delta);
    start_command(symbolic, wide, rows, cap);

    for (int unsigned r = 0; r < rows; r++) begin
      int unsigned col = $urandom % 4;
      for (int unsigned b = 0; b < per_row[r]; b++) begin
        irz_gemm_cblk_t record = '0;
        logic [AccBlockW-1:0] sum;
        for (int unsigned w = 0; w < AccBlockW / 32; w++) sum[32*w+:32] = $urandom;
        record.row = BlkDimW'(r);
        record.col = BlkDimW'(col);
        record.sum = sum;
        record.block = 1'b1;
        sums.push_back(sum);
        cols.push_back(col);
        col += 1 + $urandom % 3;
        if (kill_midway && r == rows / 2) begin
          cblk_valid <= 1'b0;
          kill <= 1'b1;
          repeat (3) @(posedge clk);
          kill <= 1'b0;
          @(posedge clk);
          if (!idle) begin
            $display("ERROR: not idle after kill");
            errors++;
          end
          return;
        end
        send(record);
      end
      begin
        irz_gemm_cblk_t record = '0;
        record.row = BlkDimW'(r);
        record.row_end = 1'b1;
        send(record);
      end
    end

    cblk_valid <= 1'b0;
    while (!idle) @(posedge clk);
    @(posedge clk);

    if (count != total) begin
      $display("ERROR: count %0d, expected %0d", count, total);
      errors++;
    end
    if (cap_overflow != (!symbolic && total > cap)) begin
      $display("ERROR: cap overflow %0d with count %0d cap %0d", cap_overflow, total, cap);
      errors++;
    end

    // row pointers
    pointer = 0;
    for (int unsigned r = 0; r <= rows; r++) begin
      longint unsigned got = read_bytes(RowptrBase + 8 * r, 8);
      if (got != pointer) begin
        $display("ERROR: rowptr[%0d] = %h, expected %0d", r, got, pointer);
        errors++;
      end
      if (r < rows) pointer += per_row[r];
    end

    // indices and values up to cap, nothing else
    element_bytes = wide ? 8 : 4;
    index = 0;
    if (!symbolic) begin
      for (int unsigned i = 0; i < total && i < cap; i++) begin
        longint unsigned got = read_bytes(ColidxBase + 4 * i, 4);
        if (got != cols[i]) begin
          $display("ERROR: colidx[%0d] = %h, expected %0d", i, got, cols[i]);
          errors++;
        end
        for (int unsigned e = 0; e < 16; e++) begin
          longint unsigned value = read_bytes(ValueBase + 16 * element_bytes * i + element_bytes * e,
                                              element_bytes);
          longint unsigned expect_value = wide ? sums[i][64*e+:64] : longint'(sums[i][32*e+:32]);
          if (value != expect_value) begin
            $display("ERROR: value %0d element %0d = %h, expected %h", i, e, value, expect_value);
            errors++;
          end
        end
      end
    end
    foreach (memory[addr]) begin
      bit in_region;
      limit = symbolic ? 0 : cap;
      in_region = (addr >= RowptrBase && addr < RowptrBase + 8 * (rows + 1)) ||
               (addr >= ColidxBase && addr < ColidxBase + 4 * limit) ||
               (addr >= ValueBase && addr < ValueBase + 16 * element_bytes * limit);
      if (!in_region) begin
        $display("ERROR: byte written outside the regions at %h", addr);
        errors++;
        break;
      end
    end
    $display("case symbolic=%0d wide=%0d rows=%0d blocks=%0d cap=%0d done at cycle %0d", symbolic,
             wide, rows, total, cap, cycle_count);
  endtask

  initial begin
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("in_rate=%d", in_rate)) in_rate = 100;
    if (!$value$plusargs("out_rate=%d", out_rate)) out_rate = 100;
    void'($urandom(seed));
    errors = 0;
    cycle_count = 0;
    rst_n = 1'b0;
    cmd_start = 1'b0;
    kill = 1'b0;
    cblk_valid = 1'b0;
    cblk = '0;
    cmd = '0;
    wr_ready = 1'b0;
    repeat (3) @(posedge clk);
    rst_n <= 1'b1;
    repeat (1 + UnitResetStages) @(posedge clk);

    run_case(0, 0, 1, 0, 0, 0);
    run_case(0, 0, 37, 5, 0, 0);
    run_case(0, 1, 29, 4, 0, 0);
    run_case(0, 0, 40, 6, -1, 0);
    run_case(0, 0, 40, 6, -1000, 0);
    run_case(0, 0, 33, 3, 1000, 0);
    run_case(0, 1, 21, 7, -7, 0);
    run_case(1, 0, 45, 6, 0, 0);
    run_case(0, 0, 30, 5, 0, 1);
    run_case(0, 0, 64, 20, -50, 0);

    if (errors == 0) $display("PASS");
    else $display("FAIL: %0d errors", errors);
    $finish;
  end

endmodule
