module irz_block_stage_delay (
    input  logic              clk_i,
    input  logic              rst_ni,
    // 32-bit cascade operands
    input  logic              fp32_valid_i,
    input  logic              fp32_int_i,
    input  logic [ 3:0][ 3:0] fp32_skip_i,
    input  logic [ 3:0]       fp32_lane_en_i,
    input  logic [ 3:0][31:0] fp32_a_i,
    input  logic [ 3:0][31:0] fp32_b_i,
    output logic              fp32_valid_o,
    output logic              fp32_int_o,
    output logic [ 3:0][ 3:0] fp32_skip_o,
    output logic [ 3:0]       fp32_lane_en_o,
    output logic [ 3:0][31:0] fp32_a_o,
    output logic [ 3:0][31:0] fp32_b_o,
    // fp64 lane operands
    input  logic              fp64_valid_i,
    input  logic [ 3:0]       fp64_skip_i,
    input  logic [ 3:0][63:0] fp64_vec_i,
    input  logic [63:0]       fp64_scalar_i,
    output logic              fp64_valid_o,
    output logic [ 3:0]       fp64_skip_o,
    output logic [ 3:0][63:0] fp64_vec_o,
    output logic [63:0]       fp64_scalar_o
);

  import irz_pkg::*;

  localparam int unsigned Dim = 4;

  typedef struct packed {
    logic is_int;
    logic [Dim-1:0][Dim-1:0] skip;
    logic [Dim-1:0] lane_en;
    logic [Dim-1:0][31:0] a;
    logic [Dim-1:0][31:0] b;
  } fp32_stage_t;

  typedef struct packed {
    logic [Dim-1:0] skip;
    logic [Dim-1:0][63:0] vec;
    logic [63:0] scalar;
  } fp64_stage_t;

  // one k-stage step of the 32-bit cascade
  fp32_stage_t fp32_in, fp32_out;

  assign fp32_in.is_int  = fp32_int_i;
  assign fp32_in.skip    = fp32_skip_i;
  assign fp32_in.lane_en = fp32_lane_en_i;
  assign fp32_in.a       = fp32_a_i;
  assign fp32_in.b       = fp32_b_i;

  irz_arith_delay #(
      .T(fp32_stage_t),
      .Depth(Fp32AddStages)
  ) u_fp32_delay (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .valid_i(fp32_valid_i),
      .data_i (fp32_in),
      .valid_o(fp32_valid_o),
      .data_o (fp32_out)
  );

  assign fp32_int_o     = fp32_out.is_int;
  assign fp32_skip_o    = fp32_out.skip;
  assign fp32_lane_en_o = fp32_out.lane_en;
  assign fp32_a_o       = fp32_out.a;
  assign fp32_b_o       = fp32_out.b;

  // one k-stage step of the fp64 lanes
  fp64_stage_t fp64_in, fp64_out;

  assign fp64_in.skip   = fp64_skip_i;
  assign fp64_in.vec    = fp64_vec_i;
  assign fp64_in.scalar = fp64_scalar_i;

  irz_arith_delay #(
      .T(fp64_stage_t),
      .Depth(Fp64AddStages)
  ) u_fp64_delay (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .valid_i(fp64_valid_i),
      .data_i (fp64_in),
      .valid_o(fp64_valid_o),
      .data_o (fp64_out)
  );

  assign fp64_skip_o   = fp64_out.skip;
  assign fp64_vec_o    = fp64_out.vec;
  assign fp64_scalar_o = fp64_out.scalar;

`ifndef SYNTHESIS
  fp32_step_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      fp32_valid_i |-> ##Fp32AddStages fp32_valid_o);
  fp64_step_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      fp64_valid_i |-> ##Fp64AddStages fp64_valid_o);
`endif

endmodule
