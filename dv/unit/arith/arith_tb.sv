module arith_tb;
  import irz_pkg::*;

  localparam int unsigned WatchdogCycles = 50_000;
  localparam int unsigned SchedDepth = 64;

  logic clk;
  logic rst_n;
  longint unsigned cycle;
  string test_name;
  string cases_dir;
  int unsigned seed;
  int unsigned gap_percent;
  int unsigned errors;
  int unsigned checked;

  initial clk = 1'b0;
  always #5 clk = ~clk;

  // flops start from random values and reset may already be low at time zero, so the first clock
  // edge in reset is the one that clears the reset stage; assertions start after it
  initial begin
    $assertoff;
    repeat (2) @(posedge clk);
    $asserton;
  end

  // watchdog
  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WatchdogCycles) begin
      $fatal(1, "watchdog expired after %0d cycles", cycle);
    end
  end

  // fma lanes
  logic lane_valid[2];
  logic lane_skip[2];
  logic [63:0] lane_a[2];
  logic [63:0] lane_b[2];
  logic [63:0] lane_c[2];
  logic lane_out_valid[2];
  logic [63:0] lane_result[2];
  logic lane_invalid[2];
  logic lane_overflow[2];
  logic [31:0] fp32_result;

  irz_fma_fp32 u_fma_fp32 (
      .clk_i      (clk),
      .rst_ni     (rst_n),
      .in_valid_i (lane_valid[0]),
      .skip_i     (lane_skip[0]),
      .a_i        (lane_a[0][31:0]),
      .b_i        (lane_b[0][31:0]),
      .c_i        (lane_c[0][31:0]),
      .out_valid_o(lane_out_valid[0]),
      .result_o   (fp32_result),
      .invalid_o  (lane_invalid[0]),
      .overflow_o (lane_overflow[0])
  );

  assign lane_result[0] = {32'h0, fp32_result};

  irz_fma_fp64 u_fma_fp64 (
      .clk_i      (clk),
      .rst_ni     (rst_n),
      .in_valid_i (lane_valid[1]),
      .skip_i     (lane_skip[1]),
      .a_i        (lane_a[1]),
      .b_i        (lane_b[1]),
      .c_i        (lane_c[1]),
      .out_valid_o(lane_out_valid[1]),
      .result_o   (lane_result[1]),
      .invalid_o  (lane_invalid[1]),
      .overflow_o (lane_overflow[1])
  );

  // lane vectors
  typedef struct {
    string group;
    logic [63:0] a;
    logic [63:0] b;
    logic [63:0] c;
    logic skip;
    logic [63:0] result;
    logic [1:0] flags;
  } lane_vec_t;

  lane_vec_t lane_vecs[$];

  task automatic load_lane(input string path);
    int fd;
    int n;
    lane_vec_t v;
    fd = $fopen(path, "r");
    if (fd == 0) $fatal(1, "cannot open %s", path);
    while (!$feof(
        fd
    )) begin
      n = $fscanf(fd, "%s %h %h %h %h %h %h\n", v.group, v.a, v.b, v.c, v.skip, v.result, v.flags);
      if (n == 7) lane_vecs.push_back(v);
    end
    $fclose(fd);
    $display("loaded %0d vectors from %s", lane_vecs.size(), path);
  endtask

  task automatic run_lane(input int lane, input int unsigned mul_stages,
                          input int unsigned add_stages);
    int sched[SchedDepth];
    longint unsigned issue_cycle[$];
    int expect_idx[$];
    int next;
    int idx;
    int unsigned lat;
    lat = mul_stages + add_stages;
    foreach (sched[i]) sched[i] = -1;
    next = 0;
    while (next < lane_vecs.size() || expect_idx.size() != 0) begin
      @(negedge clk);

      // check
      if (lane_out_valid[lane]) begin
        if (expect_idx.size() == 0) $fatal(1, "lane %0d: result without operation", lane);
        idx = expect_idx.pop_front();
        if (cycle != issue_cycle.pop_front() + lat) begin
          $fatal(1, "lane %0d: vector %0d out of time", lane, idx);
        end
        checked++;
        if (lane_result[lane] !== lane_vecs[idx].result ||
            {lane_overflow[lane], lane_invalid[lane]} !== lane_vecs[idx].flags) begin
          errors++;
          if (errors < 20) begin
            $display("MISMATCH %s #%0d a=%h b=%h c=%h skip=%0d got %h flags %b%b want %h flags %b",
                     lane_vecs[idx].group, idx, lane_vecs[idx].a, lane_vecs[idx].b,
                     lane_vecs[idx].c, lane_vecs[idx].skip, lane_result[lane], lane_overflow[lane],
                     lane_invalid[lane], lane_vecs[idx].result, lane_vecs[idx].flags);
          end
        end
      end else if (lane_invalid[lane] || lane_overflow[lane]) begin
        $fatal(1, "lane %0d: flag without result", lane);
      end

      // addend of the operation issued mul_stages cycles ago
      idx = sched[(cycle+SchedDepth-mul_stages)%SchedDepth];
      lane_c[lane] <= (idx >= 0) ? lane_vecs[idx].c : {$urandom, $urandom};
      sched[(cycle+SchedDepth-mul_stages)%SchedDepth] = -1;

      // issue
      if (next < lane_vecs.size() && ($urandom % 100) >= gap_percent) begin
        lane_valid[lane] <= 1'b1;
        lane_a[lane] <= lane_vecs[next].a;
        lane_b[lane] <= lane_vecs[next].b;
        lane_skip[lane] <= lane_vecs[next].skip;
        sched[cycle%SchedDepth] = next;
        expect_idx.push_back(next);
        issue_cycle.push_back(cycle);
        next++;
      end else begin
        lane_valid[lane] <= 1'b0;
        lane_a[lane] <= {$urandom, $urandom};
        lane_b[lane] <= {$urandom, $urandom};
        lane_skip[lane] <= 1'($urandom);
      end
    end
  endtask

  `include "arith_tb_array.svh"
  `include "arith_tb_block.svh"

  initial begin
    errors  = 0;
    checked = 0;
    cycle   = 0;
    rst_n   = 1'b0;
    foreach (lane_valid[i]) begin
      lane_valid[i] = 1'b0;
      lane_skip[i] = 1'b0;
      lane_a[i] = '0;
      lane_b[i] = '0;
      lane_c[i] = '0;
    end
    block_init();
    if (!$value$plusargs("test=%s", test_name)) $fatal(1, "no +test given");
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("cases=%s", cases_dir)) cases_dir = "dv/tests/cases/arith";
    if (!$value$plusargs("gap=%d", gap_percent)) gap_percent = 0;
    void'($urandom(seed));
    repeat (5) @(negedge clk);
    rst_n = 1'b1;
    repeat (2) @(negedge clk);

    case (test_name)
      "fma_fp32": begin
        load_lane({cases_dir, "/fma_fp32.txt"});
        run_lane(0, Fp32MulStages, Fp32AddStages);
      end
      "fma_fp64": begin
        load_lane({cases_dir, "/fma_fp64.txt"});
        run_lane(1, Fp64MulStages, Fp64AddStages);
      end
      default: run_block_test(test_name);
    endcase

    repeat (30) @(negedge clk);
    if (errors != 0) $fatal(1, "%0d of %0d checks failed", errors, checked);
    if (checked == 0) $fatal(1, "nothing was checked");
    $display("%0d checks passed", checked);
    $display("PASS %s seed %0d", test_name, seed);
    $finish;
  end

endmodule
