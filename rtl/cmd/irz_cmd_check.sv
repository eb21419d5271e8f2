module irz_cmd_check #(
    parameter logic [7:0] OpcodeMask = 8'b1111_1110
) (
    input  logic                                           clk_i,
    input  logic                                           rst_ni,
    input  logic                                           start_i,
    input  irz_pkg::irz_desc_t                             desc_i,
    output logic                                           done_o,
    output logic                                           bad_o,
    output irz_pkg::irz_region_t [irz_pkg::NumRegions-1:0] region_o,
    output logic                 [   irz_pkg::BlkDimW-1:0] mb_o,
    output logic                 [   irz_pkg::BlkDimW-1:0] kb_o,
    output logic                 [   irz_pkg::BlkDimW-1:0] nb_o
);

  localparam int unsigned Stages = 5;
  localparam int unsigned SizeW = irz_pkg::AxiAddrW + 4;
  localparam int unsigned HalfW = 16;
  localparam int unsigned CapW = 33;
  localparam int unsigned DimW = irz_pkg::DimW;
  localparam logic [31:0] MaxDim = 32'h8000_0000;
  localparam logic [63:0] MaxCount = 64'h1_0000_0000;
  localparam int unsigned NumOperands = 6;
  localparam int unsigned NumProducts = 2;
  localparam int unsigned ProductC = 0;
  localparam int unsigned ProductB = 1;

  typedef logic [SizeW-1:0] size_t;

  logic               [             Stages-1:0] valid_q;

  // stage 1 decode
  // tag, reserved words and the other flag bits play no part in the check
  /* verilator lint_off UNUSEDSIGNAL */
  irz_pkg::irz_desc_t                           d;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                                         op_spmv;
  logic                                         op_spmm;
  logic                                         op_spgemm;
  logic                                         op_symbolic;
  logic                                         op_convert;
  logic                                         op_dot;
  logic                                         op_axpy;
  logic                                         op_present;
  logic                                         to_csr;
  logic                                         uses_k;
  logic                                         uses_n;
  logic                                         uses_a_nnz;
  logic                                         uses_b_nnz;
  logic                                         uses_cap;
  logic                                         bad_type;
  logic                                         bad_dim;
  logic                                         bad_ld;
  logic                                         bad_count;
  logic                                         bad_align;
  logic               [                    2:0] in_shift;
  logic               [                    2:0] out_shift;
  logic               [               DimW+1:0] n_minus_ldc;
  logic               [               DimW+1:0] n_minus_ldb;
  logic               [               CapW-1:0] cap;
  logic               [               CapW-1:0] a_nnz;
  logic               [               CapW-1:0] b_nnz;

  logic                                         s1_bad_q;
  logic                                         s1_spmm_q;
  logic                                         s1_multi_q;
  logic                                         s1_to_bcsr_q;
  logic                                         s1_to_csr_q;
  logic                                         s1_vector_q;
  logic                                         s1_dot_q;
  logic               [                    2:0] s1_in_shift_q;
  logic               [                    2:0] s1_out_shift_q;
  logic               [            2*HalfW-1:0] s1_ll_q        [        NumProducts];
  logic               [            2*HalfW-1:0] s1_lh_q        [        NumProducts];
  logic               [            2*HalfW-1:0] s1_hl_q        [        NumProducts];
  logic               [            2*HalfW-1:0] s1_hh_q        [        NumProducts];
  logic               [               DimW+1:0] s1_n_minus_ld_q[        NumProducts];
  logic               [     irz_pkg::BlkDimW:0] s1_mb_q;
  logic               [     irz_pkg::BlkDimW:0] s1_kb_q;
  size_t                                        s1_base_m1_q   [irz_pkg::NumRegions];
  logic               [irz_pkg::NumRegions-1:0] s1_used_q;
  size_t                                        s1_op_base_m1_q[        NumOperands];
  logic                                         s1_bcsr_a_q;
  logic                                         s1_a_values_q;
  logic                                         s1_b_matrix_q;
  logic                                         s1_b_values_q;
  logic                                         s1_x_of_k_q;
  logic                                         s1_x_of_m_q;

  // stage 2 sizes
  logic                                         s2_bad_q;
  logic                                         s2_spmm_q;
  logic               [              2*HalfW:0] s2_mid_q       [        NumProducts];
  logic               [            2*HalfW-1:0] s2_ll_q        [        NumProducts];
  logic               [            2*HalfW-1:0] s2_hh_q        [        NumProducts];
  logic               [                    2:0] s2_out_shift_q;
  logic               [                    2:0] s2_in_shift_q;
  size_t                                        s2_size_q      [irz_pkg::NumRegions];
  size_t                                        s2_op_size_q   [        NumOperands];

  // stage 3 and 4 leading-dimension product
  logic                                         s3_bad_q;
  logic                                         s3_spmm_q;
  logic               [                    2:0] s3_out_shift_q;
  logic               [                    2:0] s3_in_shift_q;
  logic               [                   63:0] s3_product_q   [        NumProducts];
  size_t                                        s3_size_q      [irz_pkg::NumRegions];
  size_t                                        s3_op_size_q   [        NumOperands];
  logic                                         s4_bad_q;
  size_t                                        s4_size_q      [irz_pkg::NumRegions];
  size_t                                        s4_op_size_q   [        NumOperands];

  // stage 5 limits
  logic                                         s5_bad_q;
  logic               [irz_pkg::NumRegions-1:0] s5_over;
  size_t                                        s5_limit       [irz_pkg::NumRegions];
  logic               [        NumOperands-1:0] s5_op_over;
  size_t                                        s5_op_limit    [        NumOperands];
  logic               [irz_pkg::NumRegions-1:0] region_valid_q;
  irz_pkg::axi_addr_t                           region_base_q  [irz_pkg::NumRegions];
  irz_pkg::axi_addr_t                           region_limit_q [irz_pkg::NumRegions];

  assign d = desc_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q <= '0;
    end else begin
      valid_q <= {valid_q[Stages-2:0], start_i};
    end
  end

  // opcode, type and fields
  assign op_spmv = (d.opcode == irz_pkg::OpSpmv);
  assign op_spmm = (d.opcode == irz_pkg::OpSpmm);
  assign op_spgemm = (d.opcode == irz_pkg::OpSpgemm);
  assign op_symbolic = (d.opcode == irz_pkg::OpSymbolic);
  assign op_convert = (d.opcode == irz_pkg::OpConvert);
  assign op_dot = (d.opcode == irz_pkg::OpDot);
  assign op_axpy = (d.opcode == irz_pkg::OpAxpy);
  assign op_present  = (d.opcode != irz_pkg::OpNone) && (d.opcode[7:3] == '0) &&
                       OpcodeMask[d.opcode[2:0]];
  assign to_csr = d.flags[irz_pkg::FlagToCsrBit];

  assign uses_k = op_spmv || op_spmm || op_spgemm || op_symbolic || op_convert;
  assign uses_n = op_spmm || op_spgemm || op_symbolic;
  assign uses_a_nnz = op_spmv || op_spmm || op_spgemm || op_symbolic || op_convert;
  assign uses_b_nnz = op_spgemm || op_symbolic;
  assign uses_cap = op_spgemm || op_convert;

  assign bad_type = !op_symbolic && (d.dtype > irz_pkg::TypeInt8);
  assign bad_dim = (d.m == '0) || (d.m > MaxDim) ||
                   (uses_k && ((d.k == '0) || (d.k > MaxDim))) ||
                   (uses_n && ((d.n == '0) || (d.n > MaxDim)));
  assign bad_ld = op_spmm && ((d.ldb < d.n) || (d.ldc < d.n));
  assign bad_count = (uses_a_nnz && (d.a_nnz > MaxCount)) ||
                     (uses_b_nnz && (d.b_nnz > MaxCount)) ||
                     (uses_cap && (d.cap > MaxCount));

  assign in_shift = irz_pkg::elem_shift_in(irz_pkg::irz_dtype_e'(d.dtype));
  assign out_shift = irz_pkg::elem_shift_out(irz_pkg::irz_dtype_e'(d.dtype));

  // array alignment
  function automatic logic aligned(logic [63:0] addr, logic [2:0] shift);
    logic [63:0] low_mask;
    low_mask = (64'd1 << shift) - 64'd1;
    return (addr & low_mask) == '0;
  endfunction

  always_comb begin
    bad_align = 1'b0;
    if (op_spmv || op_spmm || op_spgemm) begin
      bad_align = !aligned(d.a_rowptr, 3'd3) || !aligned(d.a_colidx, 3'd2) ||
          (d.a_values[5:0] != '0);
    end
    if (op_spmv || op_spmm) begin
      bad_align = bad_align || (d.b_rowptr[5:0] != '0) || (d.c_rowptr[5:0] != '0);
    end
    if (op_spgemm) begin
      bad_align = bad_align || !aligned(d.b_rowptr, 3'd3) || !aligned(d.b_colidx, 3'd2) ||
          (d.b_values[5:0] != '0) || !aligned(d.c_rowptr, 3'd3) || !aligned(d.c_colidx, 3'd2) ||
          (d.c_values[5:0] != '0);
    end
    if (op_symbolic) begin
      bad_align = !aligned(d.a_rowptr, 3'd3) || !aligned(d.a_colidx, 3'd2) ||
          !aligned(d.b_rowptr, 3'd3) || !aligned(d.b_colidx, 3'd2) || !aligned(d.c_rowptr, 3'd3);
    end
    if (op_convert) begin
      bad_align = !aligned(d.a_rowptr, 3'd3) || !aligned(d.a_colidx, 3'd2) ||
          !aligned(d.c_rowptr, 3'd3) || !aligned(d.c_colidx, 3'd2);
      if (to_csr) begin
        bad_align = bad_align || (d.a_values[5:0] != '0) || !aligned(d.c_values, in_shift);
      end else begin
        bad_align = bad_align || !aligned(d.a_values, in_shift) || (d.c_values[5:0] != '0);
      end
    end
    if (op_dot) begin
      bad_align = (d.b_rowptr[5:0] != '0) || (d.b_colidx[5:0] != '0) || !aligned(d.c_rowptr, 3'd3);
    end
    if (op_axpy) begin
      bad_align = (d.b_rowptr[5:0] != '0) || (d.c_rowptr[5:0] != '0);
    end
  end

  // stage 1
  assign n_minus_ldc = (DimW + 2)'(d.n) - (DimW + 2)'(d.ldc);
  assign n_minus_ldb = (DimW + 2)'(d.n) - (DimW + 2)'(d.ldb);
  assign cap = d.cap[CapW-1:0];
  assign a_nnz = d.a_nnz[CapW-1:0];
  assign b_nnz = d.b_nnz[CapW-1:0];

  always_ff @(posedge clk_i) begin
    if (start_i) begin
      s1_bad_q <= !op_present || bad_type || bad_dim || bad_ld || bad_count || bad_align;
      s1_spmm_q <= op_spmm;
      s1_multi_q <= op_spgemm || op_symbolic || (op_convert && !to_csr);
      s1_to_bcsr_q <= op_convert && !to_csr;
      s1_to_csr_q <= op_convert && to_csr;
      s1_vector_q <= op_spmv || op_axpy;
      s1_dot_q <= op_dot;
      s1_in_shift_q <= in_shift;
      s1_out_shift_q <= out_shift;
      s1_ll_q[ProductC] <= d.m[HalfW-1:0] * d.ldc[HalfW-1:0];
      s1_lh_q[ProductC] <= d.m[HalfW-1:0] * d.ldc[2*HalfW-1:HalfW];
      s1_hl_q[ProductC] <= d.m[2*HalfW-1:HalfW] * d.ldc[HalfW-1:0];
      s1_hh_q[ProductC] <= d.m[2*HalfW-1:HalfW] * d.ldc[2*HalfW-1:HalfW];
      s1_n_minus_ld_q[ProductC] <= n_minus_ldc;
      s1_ll_q[ProductB] <= d.k[HalfW-1:0] * d.ldb[HalfW-1:0];
      s1_lh_q[ProductB] <= d.k[HalfW-1:0] * d.ldb[2*HalfW-1:HalfW];
      s1_hl_q[ProductB] <= d.k[2*HalfW-1:HalfW] * d.ldb[HalfW-1:0];
      s1_hh_q[ProductB] <= d.k[2*HalfW-1:HalfW] * d.ldb[2*HalfW-1:HalfW];
      s1_n_minus_ld_q[ProductB] <= n_minus_ldb;
      s1_mb_q <= (irz_pkg::BlkDimW + 1)'((33'(d.m) + 33'd3) >> 2);
      s1_kb_q <= (irz_pkg::BlkDimW + 1)'((33'(d.k) + 33'd3) >> 2);
      s1_base_m1_q[0] <= size_t'(d.c_rowptr) - size_t'(1);
      s1_base_m1_q[1] <= size_t'(d.c_colidx) - size_t'(1);
      s1_base_m1_q[2] <= size_t'(d.c_values) - size_t'(1);
      s1_used_q <= {uses_cap, uses_cap, 1'b1};
      s1_op_base_m1_q[0] <= size_t'(d.a_rowptr) - size_t'(1);
      s1_op_base_m1_q[1] <= size_t'(d.a_colidx) - size_t'(1);
      s1_op_base_m1_q[2] <= size_t'(d.a_values) - size_t'(1);
      s1_op_base_m1_q[3] <= size_t'(d.b_rowptr) - size_t'(1);
      s1_op_base_m1_q[4] <= size_t'(d.b_colidx) - size_t'(1);
      s1_op_base_m1_q[5] <= size_t'(d.b_values) - size_t'(1);
      s1_bcsr_a_q <= op_spmv || op_spmm || op_spgemm || op_symbolic || (op_convert && to_csr);
      s1_a_values_q <= op_spmv || op_spmm || op_spgemm || (op_convert && to_csr);
      s1_b_matrix_q <= op_spgemm || op_symbolic;
      s1_b_values_q <= op_spgemm;
      s1_x_of_k_q <= op_spmv;
      s1_x_of_m_q <= op_dot || op_axpy;
    end
  end

  // stage 2
  always_ff @(posedge clk_i) begin
    if (valid_q[0]) begin
      s2_bad_q  <= s1_bad_q;
      s2_spmm_q <= s1_spmm_q;
      for (int p = 0; p < NumProducts; p++) begin
        s2_mid_q[p] <= (2 * HalfW + 1)'(s1_lh_q[p]) + (2 * HalfW + 1)'(s1_hl_q[p]);
      end
      s2_ll_q        <= s1_ll_q;
      s2_hh_q        <= s1_hh_q;
      s2_out_shift_q <= s1_out_shift_q;
      s2_in_shift_q  <= s1_in_shift_q;

      if (s1_vector_q) begin
        s2_size_q[0] <= size_t'(d.m) << s1_out_shift_q;
      end else if (s1_multi_q) begin
        s2_size_q[0] <= (size_t'(s1_mb_q) + size_t'(1)) << 3;
      end else if (s1_to_csr_q) begin
        s2_size_q[0] <= (size_t'(d.m) + size_t'(1)) << 3;
      end else if (s1_dot_q) begin
        s2_size_q[0] <= size_t'(8);
      end else begin
        s2_size_q[0] <= '0;
      end

      s2_size_q[1] <= s1_used_q[1] ? size_t'(cap) << 2 : '0;

      if (s1_to_bcsr_q) begin
        s2_size_q[2] <= size_t'(cap) << (3'd4 + s1_in_shift_q);
      end else if (s1_to_csr_q) begin
        s2_size_q[2] <= size_t'(cap) << s1_in_shift_q;
      end else if (s1_used_q[2]) begin
        s2_size_q[2] <= size_t'(cap) << (3'd4 + s1_out_shift_q);
      end else begin
        s2_size_q[2] <= '0;
      end

      // operand arrays, dense B of spmm follows in stage 4
      if (s1_bcsr_a_q) begin
        s2_op_size_q[0] <= (size_t'(s1_mb_q) + size_t'(1)) << 3;
      end else if (s1_to_bcsr_q) begin
        s2_op_size_q[0] <= (size_t'(d.m) + size_t'(1)) << 3;
      end else begin
        s2_op_size_q[0] <= '0;
      end

      s2_op_size_q[1] <= (s1_bcsr_a_q || s1_to_bcsr_q) ? size_t'(a_nnz) << 2 : '0;

      if (s1_a_values_q) begin
        s2_op_size_q[2] <= size_t'(a_nnz) << (3'd4 + s1_in_shift_q);
      end else if (s1_to_bcsr_q) begin
        s2_op_size_q[2] <= size_t'(a_nnz) << s1_in_shift_q;
      end else begin
        s2_op_size_q[2] <= '0;
      end

      if (s1_b_matrix_q) begin
        s2_op_size_q[3] <= (size_t'(s1_kb_q) + size_t'(1)) << 3;
      end else if (s1_x_of_k_q) begin
        s2_op_size_q[3] <= size_t'(d.k) << s1_in_shift_q;
      end else if (s1_x_of_m_q) begin
        s2_op_size_q[3] <= size_t'(d.m) << s1_in_shift_q;
      end else begin
        s2_op_size_q[3] <= '0;
      end

      if (s1_b_matrix_q) begin
        s2_op_size_q[4] <= size_t'(b_nnz) << 2;
      end else if (s1_dot_q) begin
        s2_op_size_q[4] <= size_t'(d.m) << s1_in_shift_q;
      end else begin
        s2_op_size_q[4] <= '0;
      end

      s2_op_size_q[5] <= s1_b_values_q ? size_t'(b_nnz) << (3'd4 + s1_in_shift_q) : '0;
    end
  end

  // stage 3
  always_ff @(posedge clk_i) begin
    if (valid_q[1]) begin
      s3_bad_q       <= s2_bad_q;
      s3_spmm_q      <= s2_spmm_q;
      s3_out_shift_q <= s2_out_shift_q;
      s3_in_shift_q  <= s2_in_shift_q;
      for (int p = 0; p < NumProducts; p++) begin
        s3_product_q[p] <= {s2_hh_q[p], s2_ll_q[p]} + (64'(s2_mid_q[p]) << HalfW);
      end
      s3_size_q    <= s2_size_q;
      s3_op_size_q <= s2_op_size_q;
    end
  end

  // stage 4
  always_ff @(posedge clk_i) begin
    if (valid_q[2]) begin
      s4_bad_q     <= s3_bad_q;
      s4_size_q    <= s3_size_q;
      s4_op_size_q <= s3_op_size_q;
      if (s3_spmm_q) begin
        s4_size_q[0] <= (size_t'(s3_product_q[ProductC]) + size_t'($signed(
            s1_n_minus_ld_q[ProductC]
        ))) << s3_out_shift_q;
        s4_op_size_q[3] <= (size_t'(s3_product_q[ProductB]) + size_t'($signed(
            s1_n_minus_ld_q[ProductB]
        ))) << s3_in_shift_q;
      end
    end
  end

  // stage 5 limits and the address-space check
  for (genvar r = 0; r < irz_pkg::NumRegions; r++) begin : gen_limit
    assign s5_limit[r] = s1_base_m1_q[r] + s4_size_q[r];
    assign s5_over[r]  = (s4_size_q[r] != '0) && (s5_limit[r][SizeW-1:irz_pkg::AxiAddrW] != '0);
  end

  for (genvar o = 0; o < NumOperands; o++) begin : gen_operand_limit
    assign s5_op_limit[o] = s1_op_base_m1_q[o] + s4_op_size_q[o];
    assign s5_op_over[o]  = (s4_op_size_q[o] != '0) &&
        (s5_op_limit[o][SizeW-1:irz_pkg::AxiAddrW] != '0);
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s5_bad_q <= 1'b0;
    end else if (valid_q[3]) begin
      s5_bad_q <= s4_bad_q || (|(s5_over & s1_used_q)) || (|s5_op_over);
    end
  end

  // valid bits are reset because they steer the write engine's region guard
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      region_valid_q <= '0;
    end else if (valid_q[3]) begin
      for (int r = 0; r < irz_pkg::NumRegions; r++) begin
        region_valid_q[r] <= s1_used_q[r] && (s4_size_q[r] != '0);
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (valid_q[3]) begin
      for (int r = 0; r < irz_pkg::NumRegions; r++) begin
        region_limit_q[r] <= s5_limit[r][irz_pkg::AxiAddrW-1:0];
      end
      region_base_q[0] <= d.c_rowptr;
      region_base_q[1] <= d.c_colidx;
      region_base_q[2] <= d.c_values;
      mb_o <= irz_pkg::blocks_of(d.m);
      kb_o <= irz_pkg::blocks_of(d.k);
      nb_o <= irz_pkg::blocks_of(d.n);
    end
  end

  for (genvar r = 0; r < irz_pkg::NumRegions; r++) begin : gen_region
    assign region_o[r].valid = region_valid_q[r];
    assign region_o[r].base  = region_base_q[r];
    assign region_o[r].limit = region_limit_q[r];
  end

  assign done_o = valid_q[Stages-1];
  assign bad_o  = s5_bad_q;

`ifndef SYNTHESIS
  property p_desc_stable;
    @(posedge clk_i) disable iff (!rst_ni) (|valid_q[Stages-2:0]) |-> $stable(
        desc_i
    );
  endproperty
  assert property (p_desc_stable);

  property p_one_at_a_time;
    @(posedge clk_i) disable iff (!rst_ni) start_i |-> !(|valid_q[Stages-2:0]);
  endproperty
  assert property (p_one_at_a_time);
`endif

endmodule
