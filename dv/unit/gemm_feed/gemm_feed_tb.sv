module gemm_feed_tb;

  logic clk;
  logic run_test_cfg;
  logic run_default_cfg;
  longint unsigned watchdog;
  longint unsigned cycles;

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  // flops start from random values and reset may already be low at time zero, so the first clock
  // edge in reset is the one that clears the reset stages; assertions start after it
  initial begin
    $assertoff;
    repeat (2) @(posedge clk);
    $asserton;
  end

  always @(posedge clk) begin
    cycles <= cycles + 1;
    if (cycles > watchdog) begin
      $display("gemm_feed_tb: FAIL watchdog after %0d cycles", cycles);
      $fatal(1, "watchdog");
    end
  end

  initial begin
    int unsigned seed;
    string cfg_name;
    cycles = 0;
    run_test_cfg = 1'b0;
    run_default_cfg = 1'b0;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    if (!$value$plusargs("watchdog=%d", watchdog)) watchdog = 3000000;
    if (!$value$plusargs("gap=%d", gemm_feed_tb_pkg::tb_gap)) gemm_feed_tb_pkg::tb_gap = 0;
    if (!$value$plusargs("latency=%d", gemm_feed_tb_pkg::tb_latency)) begin
      gemm_feed_tb_pkg::tb_latency = 300;
    end
    if (!$value$plusargs("jitter=%d", gemm_feed_tb_pkg::tb_jitter)) begin
      gemm_feed_tb_pkg::tb_jitter = 100;
    end
    if (!$value$plusargs("cfg=%s", cfg_name)) cfg_name = "test";
    gemm_feed_tb_pkg::tb_trace = $test$plusargs("trace");
    $display("gemm_feed_tb: cfg %s seed %0d gap %0d", cfg_name, seed, gemm_feed_tb_pkg::tb_gap);
    @(posedge clk);
    if (cfg_name == "default") begin
      run_default_cfg = 1'b1;
    end else begin
      run_test_cfg = 1'b1;
    end
  end

  gemm_feed_env #(
      .Cfg(irz_pkg::IrzTestCfg)
  ) u_test_env (
      .clk(clk),
      .run(run_test_cfg)
  );

  gemm_feed_env #(
      .Cfg(irz_pkg::IrzDefaultCfg)
  ) u_default_env (
      .clk(clk),
      .run(run_default_cfg)
  );

endmodule
