module irz_vec_int8_lane (
    input  logic                                                     clk_i,
    input  logic [irz_pkg::Fp32MulStages+irz_pkg::Fp32AddStages-1:0] stage_en_i,
    input  logic [                                             31:0] alpha_i,
    input  logic [                                              7:0] x_i,
    input  logic [                                             31:0] y_i,
    output logic [                                             31:0] sum_o
);

  import irz_pkg::*;

  localparam int unsigned Lat32 = Fp32MulStages + Fp32AddStages;
  localparam int unsigned IntTail = Lat32 - 2;

  // x is multiplied as unsigned, and alpha shifted left by 8 is subtracted when x is negative.
  logic [23:0] low_q;
  logic [15:0] high_q;
  logic [31:0] sign_q;
  logic [31:0] prod_q;
  logic [31:0] sum_q  [IntTail];

  always_ff @(posedge clk_i) begin
    if (stage_en_i[0]) begin
      low_q  <= alpha_i[15:0] * x_i;
      high_q <= 16'(alpha_i[31:16] * x_i);
      sign_q <= x_i[7] ? {alpha_i[23:0], 8'd0} : 32'd0;
    end
    if (stage_en_i[1]) begin
      prod_q <= 32'(low_q) + {high_q, 16'd0} - sign_q;
    end
    if (stage_en_i[2]) begin
      sum_q[0] <= prod_q + y_i;
    end
    for (int s = 1; s < IntTail; s++) begin
      if (stage_en_i[s+2]) begin
        sum_q[s] <= sum_q[s-1];
      end
    end
  end

  assign sum_o = sum_q[IntTail-1];

endmodule
