module accum_tb;

  logic clk;
  logic run_test_cfg;
  logic run_default_cfg;
  longint unsigned cycles;
  longint unsigned watchdog;

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  initial cycles = 0;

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
      $fatal(1, "watchdog: no end after %0d cycles", cycles);
    end
  end

  initial begin
    int unsigned seed;
    string cfg_name;
    run_test_cfg = 1'b0;
    run_default_cfg = 1'b0;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    if (!$value$plusargs("watchdog=%d", watchdog)) watchdog = 2000000;
    if (!$value$plusargs("cfg=%s", cfg_name)) cfg_name = "default";
    $display("accum_tb: cfg %s seed %0d", cfg_name, seed);
    @(posedge clk);
    if (cfg_name == "test") begin
      run_test_cfg = 1'b1;
    end else begin
      run_default_cfg = 1'b1;
    end
  end

  accum_env #(
      .Cfg(irz_pkg::IrzDefaultCfg)
  ) u_default_env (
      .clk(clk),
      .run(run_default_cfg)
  );

  accum_env #(
      .Cfg(irz_pkg::IrzTestCfg)
  ) u_test_env (
      .clk(clk),
      .run(run_test_cfg)
  );

endmodule
