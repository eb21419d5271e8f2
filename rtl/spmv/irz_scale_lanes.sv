module irz_scale_lanes #(
    parameter bit HasFp64 = 1'b1,
    localparam int unsigned Lanes = 4,
    localparam int unsigned PieceW = Lanes * 64
) (
    input  logic              clk_i,
    input  logic              rst_ni,
    input  logic              clear_i,
    input  logic              fp64_i,
    input  logic              int8_i,
    input  logic              beta_zero_i,
    // the high words are used only by the fp64 lanes
    // verilator lint_off UNUSEDSIGNAL
    input  logic [      63:0] alpha_i,
    input  logic [      63:0] beta_i,
    // verilator lint_on UNUSEDSIGNAL
    input  logic [ Lanes-1:0] go_i,
    input  logic [PieceW-1:0] sum_i,
    // verilator lint_off UNUSEDSIGNAL
    input  logic [PieceW-1:0] old_i,
    // verilator lint_on UNUSEDSIGNAL
    output logic [PieceW-1:0] result_o,
    output logic              invalid_o,
    output logic              overflow_o
);

  import irz_pkg::*;

  localparam logic [31:0] NegZero32 = 32'h8000_0000;
  localparam logic [63:0] NegZero64 = 64'h8000_0000_0000_0000;

  logic fp32;

  assign fp32 = ~fp64_i & ~int8_i;

  // sums wait for the beta product
  logic [PieceW-1:0] sum_delay_q[Fp64AddStages];
  logic [ Lanes-1:0] go_delay_q [Fp64AddStages];
  // verilator lint_off UNUSEDSIGNAL
  logic [PieceW-1:0] sum32;
  logic [PieceW-1:0] sum64;
  // verilator lint_on UNUSEDSIGNAL
  logic [ Lanes-1:0] go32;
  // verilator lint_off UNUSEDSIGNAL
  logic [ Lanes-1:0] go64;
  // verilator lint_on UNUSEDSIGNAL

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int s = 0; s < Fp64AddStages; s++) begin
        go_delay_q[s] <= '0;
      end
    end else if (clear_i) begin
      for (int s = 0; s < Fp64AddStages; s++) begin
        go_delay_q[s] <= '0;
      end
    end else begin
      go_delay_q[0] <= go_i;
      for (int s = 1; s < Fp64AddStages; s++) begin
        go_delay_q[s] <= go_delay_q[s-1];
      end
    end
  end

  always_ff @(posedge clk_i) begin
    sum_delay_q[0] <= sum_i;
    for (int s = 1; s < Fp64AddStages; s++) begin
      sum_delay_q[s] <= sum_delay_q[s-1];
    end
  end

  assign sum32 = sum_delay_q[Fp32AddStages-1];
  assign sum64 = sum_delay_q[Fp64AddStages-1];
  assign go32  = go_delay_q[Fp32AddStages-1];
  assign go64  = go_delay_q[Fp64AddStages-1];

  // fp32 and bf16 lanes
  logic [Lanes-1:0] beta_valid32;
  logic [     31:0] beta_result32    [Lanes];
  logic [Lanes-1:0] beta_invalid32;
  logic [Lanes-1:0] beta_overflow32;
  logic [Lanes-1:0] alpha_valid32;
  logic [     31:0] alpha_result32   [Lanes];
  logic [Lanes-1:0] alpha_invalid32;
  logic [Lanes-1:0] alpha_overflow32;

  for (genvar i = 0; i < Lanes; i++) begin : gen_lane32
    irz_fma_fp32 u_beta (
        .clk_i      (clk_i),
        .rst_ni     (rst_ni),
        .in_valid_i (go_i[i] & ~beta_zero_i & fp32),
        .skip_i     (1'b0),
        .a_i        (beta_i[31:0]),
        .b_i        (old_i[32*i+:32]),
        .c_i        (NegZero32),
        .out_valid_o(beta_valid32[i]),
        .result_o   (beta_result32[i]),
        .invalid_o  (beta_invalid32[i]),
        .overflow_o (beta_overflow32[i])
    );

    irz_fma_fp32 u_alpha (
        .clk_i      (clk_i),
        .rst_ni     (rst_ni),
        .in_valid_i (go32[i] & fp32),
        .skip_i     (1'b0),
        .a_i        (alpha_i[31:0]),
        .b_i        (sum32[32*i+:32]),
        .c_i        (beta_zero_i ? NegZero32 : beta_result32[i]),
        .out_valid_o(alpha_valid32[i]),
        .result_o   (alpha_result32[i]),
        .invalid_o  (alpha_invalid32[i]),
        .overflow_o (alpha_overflow32[i])
    );
  end

  // fp64 lanes, only where the row slice of an fp64 block is handled
  logic [Lanes-1:0] beta_valid64;
  // verilator lint_off UNUSEDSIGNAL
  logic [     63:0] beta_result64    [Lanes];
  // verilator lint_on UNUSEDSIGNAL
  logic [Lanes-1:0] beta_invalid64;
  logic [Lanes-1:0] beta_overflow64;
  logic [Lanes-1:0] alpha_valid64;
  logic [     63:0] alpha_result64   [Lanes];
  logic [Lanes-1:0] alpha_invalid64;
  logic [Lanes-1:0] alpha_overflow64;

  for (genvar i = 0; i < Lanes; i++) begin : gen_lane64
    if (HasFp64) begin : gen_fma
      irz_fma_fp64 u_beta (
          .clk_i      (clk_i),
          .rst_ni     (rst_ni),
          .in_valid_i (go_i[i] & ~beta_zero_i & fp64_i),
          .skip_i     (1'b0),
          .a_i        (beta_i),
          .b_i        (old_i[64*i+:64]),
          .c_i        (NegZero64),
          .out_valid_o(beta_valid64[i]),
          .result_o   (beta_result64[i]),
          .invalid_o  (beta_invalid64[i]),
          .overflow_o (beta_overflow64[i])
      );

      irz_fma_fp64 u_alpha (
          .clk_i      (clk_i),
          .rst_ni     (rst_ni),
          .in_valid_i (go64[i] & fp64_i),
          .skip_i     (1'b0),
          .a_i        (alpha_i),
          .b_i        (sum64[64*i+:64]),
          .c_i        (beta_zero_i ? NegZero64 : beta_result64[i]),
          .out_valid_o(alpha_valid64[i]),
          .result_o   (alpha_result64[i]),
          .invalid_o  (alpha_invalid64[i]),
          .overflow_o (alpha_overflow64[i])
      );
    end else begin : gen_none
      assign beta_valid64[i] = 1'b0;
      assign beta_result64[i] = '0;
      assign beta_invalid64[i] = 1'b0;
      assign beta_overflow64[i] = 1'b0;
      assign alpha_valid64[i] = 1'b0;
      assign alpha_result64[i] = '0;
      assign alpha_invalid64[i] = 1'b0;
      assign alpha_overflow64[i] = 1'b0;
    end
  end

  // int8 lanes
  logic [31:0] int_result[Lanes];

  for (genvar i = 0; i < Lanes; i++) begin : gen_lane_int8
    irz_scale_int8 u_int8 (
        .clk_i      (clk_i),
        .rst_ni     (rst_ni),
        .clear_i    (clear_i),
        .go_i       (go_i[i] & int8_i),
        .beta_zero_i(beta_zero_i),
        .alpha_i    (alpha_i[31:0]),
        .beta_i     (beta_i[31:0]),
        .sum_i      (sum_i[32*i+:32]),
        .old_i      (old_i[32*i+:32]),
        .result_o   (int_result[i])
    );
  end

  // results and flags at the lane latency of the type
  always_comb begin
    result_o = '0;
    for (int i = 0; i < Lanes; i++) begin
      if (fp64_i) begin
        result_o[64*i+:64] = alpha_result64[i];
      end else if (int8_i) begin
        result_o[32*i+:32] = int_result[i];
      end else begin
        result_o[32*i+:32] = alpha_result32[i];
      end
    end
  end

  // beta flags wait for the alpha pass of the same element, so the flags of an output leave with it
  logic [Fp64AddStages-1:0][1:0] beta_flags_q;
  logic [1:0] beta_flags32;
  logic [1:0] beta_flags64;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      beta_flags_q <= '0;
    end else begin
      beta_flags_q[0] <= fp64_i ? {|beta_invalid64, |beta_overflow64} :
          {|beta_invalid32, |beta_overflow32};
      for (int s = 1; s < Fp64AddStages; s++) begin
        beta_flags_q[s] <= beta_flags_q[s-1];
      end
    end
  end

  assign beta_flags32 = beta_flags_q[Fp32AddStages-1];
  assign beta_flags64 = beta_flags_q[Fp64AddStages-1];
  assign invalid_o = fp64_i ? (beta_flags64[1] | (|alpha_invalid64)) :
      (beta_flags32[1] | (|alpha_invalid32));
  assign overflow_o = fp64_i ? (beta_flags64[0] | (|alpha_overflow64)) :
      (beta_flags32[0] | (|alpha_overflow32));

`ifndef SYNTHESIS
  // both passes of one element leave together
  lanes32_agree_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni || clear_i)
      alpha_valid32 != '0 && !beta_zero_i |-> $past(
      beta_valid32, Fp32AddStages
  ) == alpha_valid32);
  lanes64_agree_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni || clear_i)
      alpha_valid64 != '0 && !beta_zero_i |-> $past(
      beta_valid64, Fp64AddStages
  ) == alpha_valid64);
  one_type_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !(fp64_i && int8_i));
`endif

endmodule
