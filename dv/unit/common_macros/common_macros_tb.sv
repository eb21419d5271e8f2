module common_macros_tb;

  localparam int unsigned NumShapes = 6;
  localparam longint unsigned WatchdogCycles = 200000;

  logic clk;
  logic active;
  int cycles;
  int seed;
  longint unsigned cycle_count;
  int errors[NumShapes];
  int reads[NumShapes];
  int total_errors;

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  always @(posedge clk) begin
    cycle_count <= cycle_count + 1;
    if (cycle_count > WatchdogCycles) begin
      $fatal(1, "watchdog: no end after %0d cycles", cycle_count);
    end
  end

  // one shape per macro tiling, plus shapes left in flops
  common_ram_check #(
      .Width(256),
      .Depth(512)
  ) u_256x512 (
      .clk_i   (clk),
      .active_i(active),
      .errors_o(errors[0]),
      .reads_o (reads[0])
  );

  common_ram_check #(
      .Width(512),
      .Depth(128)
  ) u_512x128 (
      .clk_i   (clk),
      .active_i(active),
      .errors_o(errors[1]),
      .reads_o (reads[1])
  );

  common_ram_check #(
      .Width(64),
      .Depth(256)
  ) u_64x256 (
      .clk_i   (clk),
      .active_i(active),
      .errors_o(errors[2]),
      .reads_o (reads[2])
  );

  common_ram_check #(
      .Width(32),
      .Depth(512)
  ) u_32x512 (
      .clk_i   (clk),
      .active_i(active),
      .errors_o(errors[3]),
      .reads_o (reads[3])
  );

  common_ram_check #(
      .Width(64),
      .Depth(64)
  ) u_64x64 (
      .clk_i   (clk),
      .active_i(active),
      .errors_o(errors[4]),
      .reads_o (reads[4])
  );

  common_ram_check #(
      .Width(92),
      .Depth(64)
  ) u_92x64 (
      .clk_i   (clk),
      .active_i(active),
      .errors_o(errors[5]),
      .reads_o (reads[5])
  );

  initial begin
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("cycles=%d", cycles)) cycles = 20000;
    void'($urandom(seed));
    cycle_count = 0;
    active = 1'b0;
    repeat (4) @(posedge clk);
    active = 1'b1;
    repeat (cycles) @(posedge clk);
    active = 1'b0;
    repeat (4) @(posedge clk);

    total_errors = 0;
    for (int i = 0; i < NumShapes; i++) begin
      total_errors += errors[i];
      if (reads[i] == 0) $fatal(1, "shape %0d never read", i);
    end
    $display("reads %0d %0d %0d %0d %0d %0d", reads[0], reads[1], reads[2], reads[3], reads[4],
             reads[5]);
    if (total_errors != 0) $fatal(1, "%0d mismatches", total_errors);
    $display("PASS");
    $finish;
  end

endmodule
