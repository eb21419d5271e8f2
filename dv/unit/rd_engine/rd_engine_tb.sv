module rd_engine_tb;

  import rd_engine_tb_pkg::*;

  localparam longint unsigned DefaultWatchdog = 400000;

  logic clk;
  logic run_test_cfg;
  logic run_default_cfg;
  longint unsigned watchdog;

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
    if (!$value$plusargs("watchdog=%d", watchdog)) watchdog = DefaultWatchdog;
    if (!$value$plusargs("latency=%d", tb_latency)) tb_latency = 300;
    if (!$value$plusargs("jitter=%d", tb_jitter)) tb_jitter = 100;
    if (!$value$plusargs("ar_stall=%d", tb_ar_stall)) tb_ar_stall = 0;
    if (!$value$plusargs("r_gap=%d", tb_r_gap)) tb_r_gap = 0;
    if (!$value$plusargs("interleave=%d", tb_interleave)) tb_interleave = 1'b1;
    if (!$value$plusargs("err_permille=%d", tb_err_permille)) tb_err_permille = 0;
    tb_err_salt = mix(64'(seed));
    tb_trace = $test$plusargs("trace");
    if (!$value$plusargs("cfg=%s", cfg_name)) cfg_name = "test";
    $display("rd_engine_tb: cfg %s seed %0d latency %0d jitter %0d", cfg_name, seed, tb_latency,
             tb_jitter);
    @(posedge clk);
    if (cfg_name == "default") begin
      run_default_cfg = 1'b1;
    end else begin
      run_test_cfg = 1'b1;
    end
  end

  rd_engine_env #(
      .Cfg(irz_pkg::IrzTestCfg)
  ) u_test_env (
      .clk(clk),
      .run(run_test_cfg)
  );

  rd_engine_env #(
      .Cfg(irz_pkg::IrzDefaultCfg)
  ) u_default_env (
      .clk(clk),
      .run(run_default_cfg)
  );

endmodule
