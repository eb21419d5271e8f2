module wr_engine_tb;

  // one environment per configuration; +cfg= picks the one whose clock runs
  wr_engine_env #(
      .Cfg    (irz_pkg::IrzDefaultCfg),
      .CfgName("default")
  ) u_default ();

  wr_engine_env #(
      .Cfg    (irz_pkg::IrzTestCfg),
      .CfgName("test")
  ) u_test ();

endmodule
