module bcache_tb;

  import bcache_tb_pkg::*;

  longint unsigned watchdog;
  logic            clk;
  logic            run_test_cfg;
  logic            run_default_cfg;

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  // cycle count and watchdog
  initial tb_cycle = 0;

  always @(posedge clk) begin
    tb_cycle <= tb_cycle + 1;
    if (tb_cycle > watchdog) begin
      $fatal(1, "watchdog: no end after %0d cycles", tb_cycle);
    end
  end

  initial begin
    int unsigned seed;
    string cfg_name;
    run_test_cfg = 1'b0;
    run_default_cfg = 1'b0;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    if (!$value$plusargs("watchdog=%d", watchdog)) watchdog = 3000000;
    if (!$value$plusargs("cfg=%s", cfg_name)) cfg_name = "test";
    $display("bcache_tb: cfg %s seed %0d", cfg_name, seed);
    if ($test$plusargs("trace")) begin
      $dumpfile("bcache_tb.fst");
      $dumpvars(0, bcache_tb);
    end
    @(posedge clk);
    if (cfg_name == "default") begin
      run_default_cfg = 1'b1;
    end else begin
      run_test_cfg = 1'b1;
    end
  end

  bcache_env #(
      .Cfg(irz_pkg::IrzTestCfg)
  ) u_test_env (
      .clk(clk),
      .run(run_test_cfg)
  );

`ifndef BCACHE_TB_TEST_CFG_ONLY
  bcache_env #(
      .Cfg(irz_pkg::IrzDefaultCfg)
  ) u_default_env (
      .clk(clk),
      .run(run_default_cfg)
  );
`endif

endmodule
