module irz_block_unit (
    input  logic                                            clk_i,
    input  logic                                            rst_ni,
    input  irz_pkg::irz_dtype_e                             dtype_i,
    input  logic                                            prod_valid_i,
    output logic                                            prod_ready_o,
    input  irz_pkg::irz_blk_prod_t                          prod_i,
    input  logic                   [irz_pkg::AccBlockW-1:0] sum_i,
    output logic                                            res_valid_o,
    output irz_pkg::irz_blk_sum_t                           res_o,
    output logic                                            flag_invalid_o,
    output logic                                            flag_overflow_o,
    output logic                                            idle_o
);

  // verilated once and shared by the four units, so the simulation build stays small
  /*verilator hier_block*/

  import irz_pkg::*;

  localparam int unsigned Dim = 4;
  localparam int unsigned Elem32W = 32;
  localparam int unsigned Elem64W = 64;
  localparam int unsigned Bf16W = 16;
  localparam int unsigned Int8W = 8;
  localparam int unsigned Lat32 = Fp32MulStages + Dim * Fp32AddStages;
  localparam int unsigned Lat64 = Fp64MulStages + Dim * Fp64AddStages;
  localparam int unsigned InflightW = 6;

  typedef logic [Elem32W-1:0] elem32_t;
  typedef logic [Elem64W-1:0] elem64_t;

  // operands of one k-stage of the 32-bit cascade
  typedef struct packed {
    logic is_int;
    logic [Dim-1:0][Dim-1:0] skip;
    logic [Dim-1:0] lane_en;
    logic [Dim-1:0][Elem32W-1:0] a;
    logic [Dim-1:0][Elem32W-1:0] b;
  } stage32_t;

  // operands of one k-stage of the fp64 lanes, lane l computes vec[l] * scalar
  typedef struct packed {
    logic [Dim-1:0] skip;
    logic [Dim-1:0][Elem64W-1:0] vec;
    logic [Elem64W-1:0] scalar;
  } stage64_t;

  typedef struct packed {
    logic is_int;
    logic spmv;
    irz_blk_tag_t tag;
  } meta32_t;

  typedef struct packed {
    logic spmv;
    logic [1:0] row;
    irz_blk_tag_t tag;
  } meta64_t;

  function automatic elem32_t widen(irz_dtype_e dtype, logic [RawBlockW-1:0] raw, int unsigned idx);
    case (dtype)
      TypeBf16: return {raw[idx*Bf16W+:Bf16W], {(Elem32W - Bf16W) {1'b0}}};
      TypeInt8: return elem32_t'(raw[idx*Int8W+:Int8W]);
      default:  return raw[idx*Elem32W+:Elem32W];
    endcase
  endfunction

  logic is_fp64;
  logic accept;
  logic [1:0] phase_q;
  logic [InflightW-1:0] inflight_q;
  logic tail_q;

  assign is_fp64 = (dtype_i == TypeFp64);
  assign prod_ready_o = (phase_q == '0);
  assign accept = prod_valid_i & prod_ready_o;

  // 32-bit cascade operands
  logic issue32;

  assign issue32 = accept & ~is_fp64;

  stage32_t stage32_issue[Dim];
  stage32_t stage32_k[Dim];
  logic stage32_valid[Dim];

  for (genvar kk = 0; kk < Dim; kk++) begin : g_stage32
    stage32_t operands;

    always_comb begin
      operands.is_int = (dtype_i == TypeInt8);
      for (int unsigned j = 0; j < Dim; j++) begin
        operands.lane_en[j] = ~prod_i.spmv | (j == 0);
      end
      for (int unsigned i = 0; i < Dim; i++) begin
        operands.a[i] = widen(dtype_i, prod_i.a, Dim * i + kk);
        for (int unsigned j = 0; j < Dim; j++) begin
          operands.skip[i][j] = ~prod_i.kmask[kk] | ~prod_i.rmask[i] |
              (prod_i.spmv ? (j != 0) : ~prod_i.cmask[j]);
        end
      end
      for (int unsigned j = 0; j < Dim; j++) begin
        if (prod_i.spmv) begin
          operands.b[j] = (j == 0) ? widen(dtype_i, prod_i.b, kk) : '0;
        end else begin
          operands.b[j] = widen(dtype_i, prod_i.b, Dim * kk + j);
        end
      end
    end

    assign stage32_issue[kk] = operands;
  end

  // chain head for the 32-bit cascade
  logic spmv32_at_sum;
  logic [Dim-1:0][Dim-1:0][Elem32W-1:0] head32;

  // verilator lint_off PINCONNECTEMPTY
  // lane and mode valids repeat the unit's own metadata pipelines, so they are left open
  irz_arith_delay #(
      .T(logic),
      .Depth(Fp32MulStages)
  ) u_head32_mode (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .valid_i(issue32),
      .data_i (prod_i.spmv),
      .valid_o(),
      .data_o (spmv32_at_sum)
  );

  always_comb begin
    for (int unsigned i = 0; i < Dim; i++) begin
      for (int unsigned j = 0; j < Dim; j++) begin
        if (spmv32_at_sum) begin
          head32[i][j] = (j == 0) ? sum_i[i*Elem32W+:Elem32W] : '0;
        end else begin
          head32[i][j] = sum_i[(Dim*i+j)*Elem32W+:Elem32W];
        end
      end
    end
  end

  // fp32 and int8 lanes
  logic [Dim-1:0][Dim-1:0][Dim-1:0][Elem32W-1:0] chain_fp32;
  logic [Dim-1:0][Dim-1:0][Dim-1:0][Elem32W-1:0] chain_int8;
  logic [Dim-1:0][Dim-1:0][Dim-1:0] invalid32;
  logic [Dim-1:0][Dim-1:0][Dim-1:0] overflow32;

  for (genvar kk = 0; kk < Dim; kk++) begin : g_k32
    for (genvar i = 0; i < Dim; i++) begin : g_row
      for (genvar j = 0; j < Dim; j++) begin : g_col
        logic lane_valid;
        logic fp_valid;
        logic int_valid;
        elem32_t addend;

        assign lane_valid = stage32_valid[kk] & stage32_k[kk].lane_en[j];
        assign fp_valid   = lane_valid & ~stage32_k[kk].is_int;
        assign int_valid  = lane_valid & stage32_k[kk].is_int;

        if (kk == 0) begin : g_head
          assign addend = head32[i][j];
        end else begin : g_link
          assign addend = stage32_k[kk].is_int ? chain_int8[kk-1][i][j] : chain_fp32[kk-1][i][j];
        end

        irz_fma_fp32 u_fma (
            .clk_i      (clk_i),
            .rst_ni     (rst_ni),
            .in_valid_i (fp_valid),
            .skip_i     (stage32_k[kk].skip[i][j]),
            .a_i        (stage32_k[kk].a[i]),
            .b_i        (stage32_k[kk].b[j]),
            .c_i        (addend),
            .out_valid_o(),
            .result_o   (chain_fp32[kk][i][j]),
            .invalid_o  (invalid32[kk][i][j]),
            .overflow_o (overflow32[kk][i][j])
        );

        irz_mac_int8 u_mac (
            .clk_i      (clk_i),
            .rst_ni     (rst_ni),
            .in_valid_i (int_valid),
            .skip_i     (stage32_k[kk].skip[i][j]),
            .a_i        (stage32_k[kk].a[i][Int8W-1:0]),
            .b_i        (stage32_k[kk].b[j][Int8W-1:0]),
            .c_i        (addend),
            .out_valid_o(),
            .result_o   (chain_int8[kk][i][j])
        );
      end
    end
  end

  // verilator lint_on PINCONNECTEMPTY

  // 32-bit results
  meta32_t meta32_d, meta32_q;
  logic res32_valid;
  logic [AccBlockW-1:0] res32_sum;

  assign meta32_d.is_int = (dtype_i == TypeInt8);
  assign meta32_d.spmv = prod_i.spmv;
  assign meta32_d.tag = prod_i.tag;

  irz_arith_delay #(
      .T(meta32_t),
      .Depth(Lat32)
  ) u_meta32_delay (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .valid_i(issue32),
      .data_i (meta32_d),
      .valid_o(res32_valid),
      .data_o (meta32_q)
  );

  always_comb begin
    res32_sum = '0;
    for (int unsigned i = 0; i < Dim; i++) begin
      for (int unsigned j = 0; j < Dim; j++) begin
        if (!meta32_q.spmv) begin
          res32_sum[(Dim*i+j)*Elem32W+:Elem32W] =
              meta32_q.is_int ? chain_int8[Dim-1][i][j] : chain_fp32[Dim-1][i][j];
        end else if (j == 0) begin
          res32_sum[i*Elem32W+:Elem32W] =
              meta32_q.is_int ? chain_int8[Dim-1][i][j] : chain_fp32[Dim-1][i][j];
        end
      end
    end
  end

  // fp64 issue, one C row per cycle in block form
  logic issue64;
  logic [1:0] row64;
  logic [RawBlockW-1:0] a_hold_q, b_hold_q;
  logic [Dim-1:0] kmask_q, rmask_q, cmask_q;
  irz_blk_tag_t tag_q;
  logic [RawBlockW-1:0] a64, b64;
  logic [Dim-1:0] kmask64, rmask64, cmask64;
  irz_blk_tag_t tag64;
  logic spmv64;

  assign issue64 = (accept & is_fp64) | (phase_q != '0);
  assign row64   = phase_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      phase_q <= '0;
    end else if (phase_q != '0) begin
      phase_q <= phase_q + 2'd1;
    end else if (accept && is_fp64 && !prod_i.spmv) begin
      phase_q <= 2'd1;
    end
  end

  always_ff @(posedge clk_i) begin
    if (accept && is_fp64 && !prod_i.spmv) begin
      a_hold_q <= prod_i.a;
      b_hold_q <= prod_i.b;
      kmask_q  <= prod_i.kmask;
      rmask_q  <= prod_i.rmask;
      cmask_q  <= prod_i.cmask;
      tag_q    <= prod_i.tag;
    end
  end

  always_comb begin
    if (phase_q == '0) begin
      a64 = prod_i.a;
      b64 = prod_i.b;
      kmask64 = prod_i.kmask;
      rmask64 = prod_i.rmask;
      cmask64 = prod_i.cmask;
      tag64 = prod_i.tag;
      spmv64 = prod_i.spmv;
    end else begin
      a64 = a_hold_q;
      b64 = b_hold_q;
      kmask64 = kmask_q;
      rmask64 = rmask_q;
      cmask64 = cmask_q;
      tag64 = tag_q;
      spmv64 = 1'b0;
    end
  end

  stage64_t stage64_issue[Dim];
  stage64_t stage64_k[Dim];
  logic stage64_valid[Dim];

  for (genvar kk = 0; kk < Dim; kk++) begin : g_stage64
    stage64_t operands;

    always_comb begin
      for (int unsigned l = 0; l < Dim; l++) begin
        if (spmv64) begin
          operands.vec[l]  = a64[(Dim*l+kk)*Elem64W+:Elem64W];
          operands.skip[l] = ~kmask64[kk] | ~rmask64[l];
        end else begin
          operands.vec[l]  = b64[(Dim*kk+l)*Elem64W+:Elem64W];
          operands.skip[l] = ~kmask64[kk] | ~rmask64[row64] | ~cmask64[l];
        end
      end
      operands.scalar = spmv64 ? b64[kk*Elem64W+:Elem64W] : a64[(Dim*row64+kk)*Elem64W+:Elem64W];
    end

    assign stage64_issue[kk] = operands;
  end

  // operand delays, one adder pass per step
  for (genvar kk = 0; kk < Dim; kk++) begin : g_delay
    stage32_t step32[kk+1];
    stage64_t step64[kk+1];
    logic step32_valid[kk+1];
    logic step64_valid[kk+1];

    assign step32[0] = stage32_issue[kk];
    assign step32_valid[0] = issue32;
    assign step64[0] = stage64_issue[kk];
    assign step64_valid[0] = issue64;

    for (genvar m = 0; m < kk; m++) begin : g_step
      irz_block_stage_delay u_step (
          .clk_i         (clk_i),
          .rst_ni        (rst_ni),
          .fp32_valid_i  (step32_valid[m]),
          .fp32_int_i    (step32[m].is_int),
          .fp32_skip_i   (step32[m].skip),
          .fp32_lane_en_i(step32[m].lane_en),
          .fp32_a_i      (step32[m].a),
          .fp32_b_i      (step32[m].b),
          .fp32_valid_o  (step32_valid[m+1]),
          .fp32_int_o    (step32[m+1].is_int),
          .fp32_skip_o   (step32[m+1].skip),
          .fp32_lane_en_o(step32[m+1].lane_en),
          .fp32_a_o      (step32[m+1].a),
          .fp32_b_o      (step32[m+1].b),
          .fp64_valid_i  (step64_valid[m]),
          .fp64_skip_i   (step64[m].skip),
          .fp64_vec_i    (step64[m].vec),
          .fp64_scalar_i (step64[m].scalar),
          .fp64_valid_o  (step64_valid[m+1]),
          .fp64_skip_o   (step64[m+1].skip),
          .fp64_vec_o    (step64[m+1].vec),
          .fp64_scalar_o (step64[m+1].scalar)
      );
    end

    assign stage32_k[kk] = step32[kk];
    assign stage32_valid[kk] = step32_valid[kk];
    assign stage64_k[kk] = step64[kk];
    assign stage64_valid[kk] = step64_valid[kk];
  end

  // fp64 chain head, rows 1 to 3 of a block come from the held sum
  meta64_t meta64_d, head64_meta, meta64_q;
  logic head64_valid, res64_lane_valid;
  logic [Dim-1:1][Dim-1:0][Elem64W-1:0] sum_hold_q;
  logic [Dim-1:0][Elem64W-1:0] head64;

  assign meta64_d.spmv = spmv64;
  assign meta64_d.row  = row64;
  assign meta64_d.tag  = tag64;

  irz_arith_delay #(
      .T(meta64_t),
      .Depth(Fp64MulStages)
  ) u_head64_meta (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .valid_i(issue64),
      .data_i (meta64_d),
      .valid_o(head64_valid),
      .data_o (head64_meta)
  );

  always_ff @(posedge clk_i) begin
    if (head64_valid && !head64_meta.spmv && head64_meta.row == '0) begin
      for (int unsigned r = 1; r < Dim; r++) begin
        sum_hold_q[r] <= sum_i[Dim*r*Elem64W+:Dim*Elem64W];
      end
    end
  end

  always_comb begin
    for (int unsigned l = 0; l < Dim; l++) begin
      if (head64_meta.spmv || head64_meta.row == '0) begin
        head64[l] = sum_i[l*Elem64W+:Elem64W];
      end else begin
        head64[l] = sum_hold_q[head64_meta.row][l];
      end
    end
  end

  // fp64 lanes
  // verilator lint_off PINCONNECTEMPTY
  logic [Dim-1:0][Dim-1:0][Elem64W-1:0] chain_fp64;
  logic [Dim-1:0][Dim-1:0] invalid64;
  logic [Dim-1:0][Dim-1:0] overflow64;

  for (genvar kk = 0; kk < Dim; kk++) begin : g_k64
    for (genvar l = 0; l < Dim; l++) begin : g_lane
      elem64_t addend;

      if (kk == 0) begin : g_head
        assign addend = head64[l];
      end else begin : g_link
        assign addend = chain_fp64[kk-1][l];
      end

      irz_fma_fp64 u_fma (
          .clk_i      (clk_i),
          .rst_ni     (rst_ni),
          .in_valid_i (stage64_valid[kk]),
          .skip_i     (stage64_k[kk].skip[l]),
          .a_i        (stage64_k[kk].vec[l]),
          .b_i        (stage64_k[kk].scalar),
          .c_i        (addend),
          .out_valid_o(),
          .result_o   (chain_fp64[kk][l]),
          .invalid_o  (invalid64[kk][l]),
          .overflow_o (overflow64[kk][l])
      );
    end
  end

  // verilator lint_on PINCONNECTEMPTY

  // fp64 results, a block leaves with its last row
  logic res64_valid;
  logic [Dim-2:0][Dim-1:0][Elem64W-1:0] rows_q;
  logic [AccBlockW-1:0] res64_sum;

  irz_arith_delay #(
      .T(meta64_t),
      .Depth(Lat64 - Fp64MulStages)
  ) u_meta64_delay (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .valid_i(head64_valid),
      .data_i (head64_meta),
      .valid_o(res64_lane_valid),
      .data_o (meta64_q)
  );

  always_ff @(posedge clk_i) begin
    if (res64_lane_valid && !meta64_q.spmv && meta64_q.row != 2'd3) begin
      rows_q[meta64_q.row] <= chain_fp64[Dim-1];
    end
  end

  assign res64_valid = res64_lane_valid & (meta64_q.spmv | (meta64_q.row == 2'd3));

  always_comb begin
    if (meta64_q.spmv) begin
      res64_sum = AccBlockW'(chain_fp64[Dim-1]);
    end else begin
      res64_sum = {chain_fp64[Dim-1], rows_q};
    end
  end

  // results
  assign res_valid_o = res32_valid | res64_valid;
  assign res_o.sum   = res32_valid ? res32_sum : res64_sum;
  assign res_o.tag   = res32_valid ? meta32_q.tag : meta64_q.tag;

  // flags, out-of-range lanes and padding k are skipped and raise nothing
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      flag_invalid_o  <= 1'b0;
      flag_overflow_o <= 1'b0;
    end else begin
      flag_invalid_o  <= (|invalid32) | (|invalid64);
      flag_overflow_o <= (|overflow32) | (|overflow64);
    end
  end

  // occupancy
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      inflight_q <= '0;
      tail_q <= 1'b0;
    end else begin
      inflight_q <= inflight_q + InflightW'(accept) - InflightW'(res_valid_o);
      tail_q <= res_valid_o;
    end
  end

  assign idle_o = (inflight_q == '0) & ~tail_q;

`ifndef SYNTHESIS
  prod_hold_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      prod_valid_i && !prod_ready_o |=> prod_valid_i && $stable(
      prod_i
  ));
  result_has_product_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) res_valid_o |-> inflight_q != '0);
  one_result_path_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !(res32_valid && res64_valid));
  inflight_bound_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) inflight_q <= InflightW'(Lat64 + Dim));
  dtype_stable_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !idle_o |-> $stable(dtype_i));
`endif

endmodule
