module irz_mac_int8 (
    input  logic        clk_i,
    input  logic        rst_ni,
    input  logic        in_valid_i,
    input  logic        skip_i,
    input  logic [ 7:0] a_i,
    input  logic [ 7:0] b_i,
    input  logic [31:0] c_i,
    output logic        out_valid_o,
    output logic [31:0] result_o
);

  localparam int unsigned ProdW = 16;
  localparam int unsigned AccW = 32;
  localparam int unsigned Latency = irz_pkg::Fp32MulStages + irz_pkg::Fp32AddStages;

  typedef struct packed {
    logic [ProdW-1:0] prod;
    logic skip;
  } prod_t;

  prod_t prod_d, prod_q;
  logic prod_valid, sum_valid;
  logic [AccW-1:0] sum_d;

  // product, timed like the fp32 multiplier
  assign prod_d.prod = ProdW'($signed(a_i) * $signed(b_i));
  assign prod_d.skip = skip_i;

  irz_arith_delay #(
      .T(prod_t),
      .Depth(irz_pkg::Fp32MulStages)
  ) u_prod_pipe (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .valid_i(in_valid_i),
      .data_i (prod_d),
      .valid_o(prod_valid),
      .data_o (prod_q)
  );

  // wrapping accumulate
  assign sum_d = prod_q.skip ? c_i : c_i + {{(AccW - ProdW) {prod_q.prod[ProdW-1]}}, prod_q.prod};

  irz_arith_delay #(
      .T(logic [AccW-1:0]),
      .Depth(irz_pkg::Fp32AddStages)
  ) u_sum_pipe (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .valid_i(prod_valid),
      .data_i (sum_d),
      .valid_o(sum_valid),
      .data_o (result_o)
  );

  assign out_valid_o = sum_valid;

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
