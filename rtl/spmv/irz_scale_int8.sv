module irz_scale_int8 (
    input  logic        clk_i,
    input  logic        rst_ni,
    input  logic        clear_i,
    input  logic        go_i,
    input  logic        beta_zero_i,
    input  logic [31:0] alpha_i,
    input  logic [31:0] beta_i,
    input  logic [31:0] sum_i,
    input  logic [31:0] old_i,
    output logic [31:0] result_o
);

  import irz_pkg::*;

  localparam int unsigned Lat32 = Fp32AddStages + Fp32MulStages + Fp32AddStages;
  localparam int unsigned Parts = 6;

  // alpha s + beta c_old in 32-bit wrap from 16-bit partial products
  logic [31:0] part_q[Parts];
  logic [31:0] y_q[1:Lat32-1];
  logic go_q;
  logic [31:0] old;

  assign old = beta_zero_i ? 32'd0 : old_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      go_q <= 1'b0;
    end else if (clear_i) begin
      go_q <= 1'b0;
    end else begin
      go_q <= go_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (go_i) begin
      part_q[0] <= alpha_i[15:0] * sum_i[15:0];
      part_q[1] <= {16'(alpha_i[15:0] * sum_i[31:16]), 16'd0};
      part_q[2] <= {16'(alpha_i[31:16] * sum_i[15:0]), 16'd0};
      part_q[3] <= beta_i[15:0] * old[15:0];
      part_q[4] <= {16'(beta_i[15:0] * old[31:16]), 16'd0};
      part_q[5] <= {16'(beta_i[31:16] * old[15:0]), 16'd0};
    end
    if (go_q) begin
      y_q[1] <= part_q[0] + part_q[1] + part_q[2] + part_q[3] + part_q[4] + part_q[5];
    end
    for (int s = 2; s < Lat32; s++) begin
      y_q[s] <= y_q[s-1];
    end
  end

  assign result_o = y_q[Lat32-1];

endmodule
