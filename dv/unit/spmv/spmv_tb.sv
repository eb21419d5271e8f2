module spmv_tb;

  import irz_pkg::*;
  import spmv_tb_pkg::*;

  logic            clk;
  logic            rst_n;
  logic            use_default_cfg;
  int unsigned     seed;
  longint unsigned watchdog;

  // the clock starts after the falling edge of the reset, so every flop is reset before it
  initial begin
    clk = 1'b0;
    #2;
    forever #1 clk = !clk;
  end

  always @(negedge clk) begin
    tb_cycle++;
    if (tb_cycle > watchdog) begin
      $fatal(1, "watchdog expired after %0d cycles", watchdog);
    end
  end

  initial begin
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    if (!$value$plusargs("watchdog=%d", watchdog)) watchdog = 5_000_000;
    if (!$value$plusargs("lat_min=%d", tb_lat_min)) tb_lat_min = 5;
    if (!$value$plusargs("lat_max=%d", tb_lat_max)) tb_lat_max = 60;
    if (!$value$plusargs("req_stall=%d", tb_req_stall)) tb_req_stall = 10;
    if (!$value$plusargs("rsp_stall=%d", tb_rsp_stall)) tb_rsp_stall = 10;
    if (!$value$plusargs("wr_stall=%d", tb_wr_stall)) tb_wr_stall = 10;
    if (!$value$plusargs("array_stall=%d", tb_array_stall)) tb_array_stall = 10;
    use_default_cfg = $test$plusargs("default_cfg");
    if ($test$plusargs("trace")) begin
      $dumpfile("spmv_tb.fst");
      $dumpvars(0, spmv_tb);
    end
    $display("spmv_tb: seed %0d", seed);
    rst_n = 1'b1;
    #1;
    rst_n = 1'b0;
    repeat (5) @(posedge clk);
    rst_n <= 1'b1;
  end

  spmv_tb_harness #(
      .Cfg  (IrzTestCfg),
      .Large(1'b0)
  ) u_small (
      .clk_i   (clk),
      .rst_ni  (rst_n),
      .enable_i(!use_default_cfg)
  );

`ifndef SPMV_TB_NO_LARGE
  spmv_tb_harness #(
      .Cfg  (IrzDefaultCfg),
      .Large(1'b1)
  ) u_large (
      .clk_i   (clk),
      .rst_ni  (rst_n),
      .enable_i(use_default_cfg)
  );
`endif

endmodule
