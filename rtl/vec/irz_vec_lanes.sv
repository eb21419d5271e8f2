module irz_vec_lanes (
    input  logic                                           clk_i,
    input  logic                                           rst_ni,
    input  irz_pkg::irz_dtype_e                            dtype_i,
    input  logic                                           dot_mode_i,
    input  logic                                           dot_clear_i,
    input  logic                [                    63:0] alpha_i,
    // axpy beat
    input  logic                                           beat_valid_i,
    input  logic                [irz_pkg::BeatBytes/4-1:0] lane_mask_i,
    input  irz_pkg::axi_data_t                             x_i,
    input  logic                [                     1:0] sub_i,
    input  irz_pkg::axi_data_t                             y_i,
    output logic                                           out_valid_o,
    output irz_pkg::axi_data_t                             out_data_o,
    // one dot step on lane 0
    input  logic                                           step_valid_i,
    input  logic                [                    63:0] step_a_i,
    input  logic                [                    63:0] step_b_i,
    output logic                [                    63:0] dot_sum_o,
    output logic                                           busy_o,
    output logic                                           invalid_o,
    output logic                                           overflow_o
);

  import irz_pkg::*;

  localparam int unsigned Lanes32 = BeatBytes / 4;
  localparam int unsigned Lanes64 = BeatBytes / 8;
  localparam int unsigned Lat32 = Fp32MulStages + Fp32AddStages;
  localparam int unsigned Lat64 = Fp64MulStages + Fp64AddStages;

  logic                  fp64;
  logic                  int8;
  logic                  bf16;
  logic                  run32;

  axi_data_t             y_delay_q   [Fp64MulStages];
  logic      [Lat64-1:0] beat_pipe_q;
  logic      [Lat64-1:0] step_pipe_q;
  logic      [     63:0] sum_q;

  assign fp64  = (dtype_i == TypeFp64);
  assign int8  = (dtype_i == TypeInt8);
  assign bf16  = (dtype_i == TypeBf16);
  assign run32 = !fp64 && !int8;

  // y waits for the adder
  always_ff @(posedge clk_i) begin
    if (beat_valid_i) begin
      y_delay_q[0] <= y_i;
    end
    for (int s = 1; s < Fp64MulStages; s++) begin
      if (beat_pipe_q[s-1]) begin
        y_delay_q[s] <= y_delay_q[s-1];
      end
    end
  end

  // ops in flight
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      beat_pipe_q <= '0;
      step_pipe_q <= '0;
    end else begin
      beat_pipe_q <= {beat_pipe_q[Lat64-2:0], beat_valid_i};
      step_pipe_q <= {step_pipe_q[Lat64-2:0], step_valid_i};
    end
  end

  // fp32 and bf16 lanes
  /* verilator lint_off UNUSEDSIGNAL */
  logic [Lanes32-1:0] valid32;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [       31:0] result32   [Lanes32];
  logic [Lanes32-1:0] invalid32;
  logic [Lanes32-1:0] overflow32;
  logic [       31:0] chain32;

  // the running sum comes straight from lane 0 when the previous step finishes in time
  assign chain32 = valid32[0] ? result32[0] : sum_q[31:0];

  for (genvar i = 0; i < Lanes32; i++) begin : gen_lane32
    logic        go;
    logic [31:0] a;
    logic [31:0] b;
    logic [31:0] c;

    always_comb begin
      go = beat_valid_i && lane_mask_i[i] && run32;
      a  = alpha_i[31:0];
      if (bf16) begin
        b = {x_i[256*sub_i[0]+16*i+:16], 16'd0};
      end else begin
        b = x_i[32*i+:32];
      end
      c = y_delay_q[Fp32MulStages-1][32*i+:32];
      if (i == 0 && dot_mode_i) begin
        go = step_valid_i && run32;
        a  = step_a_i[31:0];
        b  = step_b_i[31:0];
        c  = chain32;
      end
    end

    irz_fma_fp32 u_fma (
        .clk_i      (clk_i),
        .rst_ni     (rst_ni),
        .in_valid_i (go),
        .skip_i     (1'b0),
        .a_i        (a),
        .b_i        (b),
        .c_i        (c),
        .out_valid_o(valid32[i]),
        .result_o   (result32[i]),
        .invalid_o  (invalid32[i]),
        .overflow_o (overflow32[i])
    );
  end

  // fp64 lanes
  /* verilator lint_off UNUSEDSIGNAL */
  logic [Lanes64-1:0] valid64;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [       63:0] result64   [Lanes64];
  logic [Lanes64-1:0] invalid64;
  logic [Lanes64-1:0] overflow64;
  logic [       63:0] chain64;

  assign chain64 = valid64[0] ? result64[0] : sum_q;

  for (genvar i = 0; i < Lanes64; i++) begin : gen_lane64
    logic        go;
    logic [63:0] a;
    logic [63:0] b;
    logic [63:0] c;

    always_comb begin
      go = beat_valid_i && lane_mask_i[i] && fp64;
      a  = alpha_i;
      b  = x_i[64*i+:64];
      c  = y_delay_q[Fp64MulStages-1][64*i+:64];
      if (i == 0 && dot_mode_i) begin
        go = step_valid_i && fp64;
        a  = step_a_i;
        b  = step_b_i;
        c  = chain64;
      end
    end

    irz_fma_fp64 u_fma (
        .clk_i      (clk_i),
        .rst_ni     (rst_ni),
        .in_valid_i (go),
        .skip_i     (1'b0),
        .a_i        (a),
        .b_i        (b),
        .c_i        (c),
        .out_valid_o(valid64[i]),
        .result_o   (result64[i]),
        .invalid_o  (invalid64[i]),
        .overflow_o (overflow64[i])
    );
  end

  // dot running sum
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sum_q <= '0;
    end else if (dot_clear_i) begin
      sum_q <= '0;
    end else if (dot_mode_i && fp64 && valid64[0]) begin
      sum_q <= result64[0];
    end else if (dot_mode_i && run32 && valid32[0]) begin
      sum_q <= {32'd0, result32[0]};
    end
  end

  // int8 lanes
  logic [31:0] int_sum[Lanes32];
  logic [Lat32-1:0] int_pipe;

  assign int_pipe = int8 ? {beat_pipe_q[Lat32-2:0], beat_valid_i} : '0;

  for (genvar i = 0; i < Lanes32; i++) begin : gen_lane_int8
    irz_vec_int8_lane u_lane (
        .clk_i     (clk_i),
        .stage_en_i(int_pipe),
        .alpha_i   (alpha_i[31:0]),
        .x_i       (x_i[128*sub_i+8*i+:8]),
        .y_i       (y_delay_q[1][32*i+:32]),
        .sum_o     (int_sum[i])
    );
  end

  // results
  always_comb begin
    out_data_o = '0;
    for (int i = 0; i < Lanes32; i++) begin
      out_data_o[32*i+:32] = int8 ? int_sum[i] : result32[i];
    end
    if (fp64) begin
      for (int i = 0; i < Lanes64; i++) begin
        out_data_o[64*i+:64] = result64[i];
      end
    end
  end

  assign out_valid_o = fp64 ? beat_pipe_q[Lat64-1] : beat_pipe_q[Lat32-1];
  assign dot_sum_o = sum_q;
  assign busy_o = (beat_pipe_q != '0) || (step_pipe_q != '0);
  assign invalid_o = (|invalid32) || (|invalid64);
  assign overflow_o = (|overflow32) || (|overflow64);

`ifndef SYNTHESIS
  property p_one_kind;
    @(posedge clk_i) disable iff (!rst_ni) !(beat_valid_i && step_valid_i);
  endproperty
  assert property (p_one_kind);

  property p_mode_matches;
    @(posedge clk_i) disable iff (!rst_ni) (beat_valid_i |-> !dot_mode_i) and (step_valid_i |-> dot_mode_i);
  endproperty
  assert property (p_mode_matches);

  // a step must not be issued before the previous sum can reach the adder
  property p_step_spacing32;
    @(posedge clk_i) disable iff (!rst_ni)
    step_valid_i && run32 |-> step_pipe_q[Fp32AddStages-2:0] == '0;
  endproperty
  assert property (p_step_spacing32);

  property p_step_spacing64;
    @(posedge clk_i) disable iff (!rst_ni)
    step_valid_i && fp64 |-> step_pipe_q[Fp64AddStages-2:0] == '0;
  endproperty
  assert property (p_step_spacing64);

  property p_lane0_timing;
    @(posedge clk_i) disable iff (!rst_ni)
    dot_mode_i && run32 |-> valid32[0] == step_pipe_q[Lat32-1];
  endproperty
  assert property (p_lane0_timing);
`endif

endmodule
