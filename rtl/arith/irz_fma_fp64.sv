module irz_fma_fp64 (
    input  logic        clk_i,
    input  logic        rst_ni,
    input  logic        in_valid_i,
    input  logic        skip_i,
    input  logic [63:0] a_i,
    input  logic [63:0] b_i,
    input  logic [63:0] c_i,
    output logic        out_valid_o,
    output logic [63:0] result_o,
    output logic        invalid_o,
    output logic        overflow_o
);

  localparam int unsigned Latency = irz_pkg::Fp64MulStages + irz_pkg::Fp64AddStages;

  irz_fma_core #(
      .ExpW(11),
      .FracW(52),
      .MulStages(irz_pkg::Fp64MulStages),
      .AddStages(irz_pkg::Fp64AddStages),
      .ChunkW(14)
  ) u_core (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (in_valid_i),
      .skip_i     (skip_i),
      .a_i        (a_i),
      .b_i        (b_i),
      .c_i        (c_i),
      .out_valid_o(out_valid_o),
      .result_o   (result_o),
      .invalid_o  (invalid_o),
      .overflow_o (overflow_o)
  );

`ifndef SYNTHESIS
  // One result per operand, a fixed latency later. A valid pipe is used rather than a sequence
  // delay, because sequence delays in the lanes crash Verilator's coverage write in the top build.
  logic [Latency-1:0] expect_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      expect_q <= '0;
    end else begin
      expect_q <= (expect_q << 1) | Latency'(in_valid_i);
    end
  end

  latency_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) out_valid_o == expect_q[Latency-1]);
`endif

endmodule
