module spmm_src_tb;

  logic clk;
  logic run_test_cfg;
  logic run_default_cfg;
  longint unsigned watchdog;
  longint unsigned cycles;

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  always @(posedge clk) begin
    cycles <= cycles + 1;
    if (cycles > watchdog) begin
      $display("spmm_src_tb: FAIL watchdog after %0d cycles", cycles);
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
    if (!$value$plusargs("watchdog=%d", watchdog)) watchdog = 5000000;
    if (!$value$plusargs("cfg=%s", cfg_name)) cfg_name = "test";
    $display("spmm_src_tb: cfg %s seed %0d", cfg_name, seed);
    @(posedge clk);
    if (cfg_name == "default") begin
      run_default_cfg = 1'b1;
    end else begin
      run_test_cfg = 1'b1;
    end
  end

  spmm_src_env #(
      .Cfg(irz_pkg::IrzTestCfg)
  ) u_test_env (
      .clk(clk),
      .run(run_test_cfg)
  );

  spmm_src_env #(
      .Cfg(irz_pkg::IrzDefaultCfg)
  ) u_default_env (
      .clk(clk),
      .run(run_default_cfg)
  );

endmodule
