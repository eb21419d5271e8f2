module irz_spmm_gather_addr (
    input  logic                                                           clk_i,
    input  logic                                                           rst_ni,
    input  logic                                                           clear_i,
    // command fields, stable while the command runs
    input  irz_pkg::axi_addr_t                                             base_i,
    input  logic                                       [irz_pkg::DimW-1:0] ldb_i,
    input  logic                                       [irz_pkg::DimW-1:0] cols_i,
    input  logic                                       [              1:0] elem_shift_i,
    input  logic                                                           breq_valid_i,
    output logic                                                           breq_ready_o,
    input  irz_pkg::irz_spmm_breq_t                                        breq_i,
    output logic                                                           out_valid_o,
    input  logic                                                           out_ready_i,
    output irz_spmm_gather_pkg::irz_spmm_gather_plan_t                     plan_o,
    output irz_spmm_gather_pkg::irz_spmm_gather_row_t                      row_o       [4],
    output logic                                                           busy_o
);

  import irz_pkg::*;
  import irz_spmm_gather_pkg::*;

  localparam int unsigned NumStages = 7;
  localparam int unsigned HalfW = 16;
  localparam int unsigned KHighW = BlkDimW - HalfW;
  localparam int unsigned MidW = 2 * HalfW + 1;
  localparam int unsigned ProdW = BlkDimW + DimW;
  localparam int unsigned LastW = RowBytesW + 1;

  typedef logic [AccAddrW:0] count_t;
  typedef logic [ElemCountW-1:0] elems_t;
  typedef logic [RowBytesW-1:0] bytes_t;
  typedef logic [LastW-1:0] last_t;

  // breq fields carried down the pipe
  typedef struct packed {
    logic [3:0]         kmask;
    logic [BlkDimW-1:0] col_first;
    count_t             col_count;
  } carry_t;

  logic                  [   NumStages-1:0] valid_q;
  logic                                     advance;
  carry_t                                   carry_q          [NumStages];

  // stage 1
  logic                  [     2*HalfW-1:0] prod_low_low_q;
  logic                  [     2*HalfW-1:0] prod_low_high_q;
  logic                  [KHighW+HalfW-1:0] prod_high_low_q;
  logic                  [KHighW+HalfW-1:0] prod_high_high_q;
  logic                  [        DimW-1:0] cols_left_q;

  // stage 2
  logic                  [        MidW-1:0] prod_mid_q;
  logic                  [       ProdW-1:0] prod_outer_q;
  elems_t                                   elems2_q;

  // stage 3
  logic                  [       ProdW-1:0] prod_q;
  elems_t                                   elems3_q;

  // stage 4
  logic                  [            63:0] first_elem_q;
  logic                  [        DimW+1:0] ldb3_q;
  elems_t                                   elems4_q;

  // stage 5
  logic                  [            63:0] row_elem_q       [        4];
  elems_t                                   elems5_q;

  // stage 6
  axi_addr_t                                row_addr_q       [        4];
  bytes_t                                   row_bytes_q;
  bytes_t                                   final_start_q;

  // stage 7
  // the low bits of the last and final bytes are not used
  /* verilator lint_off UNUSEDSIGNAL */
  last_t                                    last_byte        [        4];
  last_t                                    final_byte       [        4];
  /* verilator lint_on UNUSEDSIGNAL */
  irz_spmm_gather_plan_t                    plan_q;
  irz_spmm_gather_row_t                     row_q            [        4];

  elems_t                                   want_elems;
  logic                  [        DimW-1:0] col_elem;
  logic                  [            63:0] row_step         [        4];

  // the whole pipe stalls together when its output is held
  assign advance = !valid_q[NumStages-1] || out_ready_i;
  assign breq_ready_o = advance;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q <= '0;
    end else if (clear_i) begin
      valid_q <= '0;
    end else if (advance) begin
      valid_q <= {valid_q[NumStages-2:0], breq_valid_i};
    end
  end

  always_ff @(posedge clk_i) begin
    if (advance) begin
      carry_q[0] <= '{
          kmask: breq_i.kmask,
          col_first: breq_i.col_first,
          col_count: breq_i.col_count
      };
      for (int s = 1; s < NumStages; s++) begin
        carry_q[s] <= carry_q[s-1];
      end
    end
  end

  // partial products of k ldb
  assign col_elem = {breq_i.col_first, 2'b00};

  always_ff @(posedge clk_i) begin
    if (advance) begin
      prod_low_low_q <= breq_i.k[HalfW-1:0] * ldb_i[HalfW-1:0];
      prod_low_high_q <= breq_i.k[HalfW-1:0] * ldb_i[DimW-1:HalfW];
      prod_high_low_q <= breq_i.k[BlkDimW-1:HalfW] * ldb_i[HalfW-1:0];
      prod_high_high_q <= breq_i.k[BlkDimW-1:HalfW] * ldb_i[DimW-1:HalfW];
      cols_left_q <= cols_i - col_elem;
    end
  end

  // middle sum and element count
  assign want_elems = {carry_q[0].col_count, 2'b00};

  always_ff @(posedge clk_i) begin
    if (advance) begin
      prod_mid_q   <= MidW'(prod_low_high_q) + MidW'(prod_high_low_q);
      prod_outer_q <= {prod_high_high_q, prod_low_low_q};
      if (cols_left_q < DimW'(want_elems)) begin
        elems2_q <= elems_t'(cols_left_q);
      end else begin
        elems2_q <= want_elems;
      end
    end
  end

  // k ldb
  always_ff @(posedge clk_i) begin
    if (advance) begin
      prod_q   <= prod_outer_q + (ProdW'(prod_mid_q) << HalfW);
      elems3_q <= elems2_q;
    end
  end

  // element offset of row 4k
  always_ff @(posedge clk_i) begin
    if (advance) begin
      first_elem_q <= {prod_q, 2'b00} + {32'd0, carry_q[2].col_first, 2'b00};
      ldb3_q <= {2'b00, ldb_i} + {1'b0, ldb_i, 1'b0};
      elems4_q <= elems3_q;
    end
  end

  // element offset of each row
  assign row_step[0] = '0;
  assign row_step[1] = 64'(ldb_i);
  assign row_step[2] = 64'({ldb_i, 1'b0});
  assign row_step[3] = 64'(ldb3_q);

  always_ff @(posedge clk_i) begin
    if (advance) begin
      for (int r = 0; r < 4; r++) begin
        row_elem_q[r] <= first_elem_q + row_step[r];
      end
      elems5_q <= elems4_q;
    end
  end

  // byte address of each row
  always_ff @(posedge clk_i) begin
    if (advance) begin
      for (int r = 0; r < 4; r++) begin
        row_addr_q[r] <= base_i + (row_elem_q[r] << elem_shift_i);
      end
      row_bytes_q <= bytes_t'(elems5_q) << elem_shift_i;
      final_start_q <= bytes_t'(count_t'(carry_q[4].col_count - 1'b1)) << (3'(elem_shift_i) + 3'd2);
    end
  end

  // beats of each row, and whether the final block spans two
  always_comb begin
    for (int r = 0; r < 4; r++) begin
      last_byte[r]  = last_t'(row_addr_q[r][ByteOffW-1:0]) + last_t'(row_bytes_q) - 1'b1;
      final_byte[r] = last_t'(row_addr_q[r][ByteOffW-1:0]) + last_t'(final_start_q);
    end
  end

  always_ff @(posedge clk_i) begin
    if (advance) begin
      plan_q.kmask <= carry_q[5].kmask;
      plan_q.col_first <= carry_q[5].col_first;
      plan_q.col_count <= carry_q[5].col_count;
      for (int r = 0; r < 4; r++) begin
        plan_q.offset[r] <= row_addr_q[r][ByteOffW-1:0];
        plan_q.final_two[r] <= last_byte[r][LastW-1:ByteOffW] != final_byte[r][LastW-1:ByteOffW];
        row_q[r].beat <= row_addr_q[r][AxiAddrW-1:ByteOffW];
        row_q[r].beats <= RowBeatsW'(last_byte[r][LastW-1:ByteOffW]) + 1'b1;
      end
    end
  end

  assign out_valid_o = valid_q[NumStages-1];
  assign plan_o = plan_q;
  assign row_o = row_q;
  assign busy_o = |valid_q;

`ifndef SYNTHESIS
  property p_out_hold;
    @(posedge clk_i) disable iff (!rst_ni || clear_i)
    out_valid_o && !out_ready_i |=> out_valid_o && $stable(
        plan_o
    );
  endproperty
  assert property (p_out_hold);

  property p_breq_count;
    @(posedge clk_i) disable iff (!rst_ni || clear_i) breq_valid_i |-> breq_i.col_count != '0;
  endproperty
  assert property (p_breq_count);

  // the last block column must lie inside the matrix, or the final block could miss its beat
  property p_breq_inside;
    @(posedge clk_i) disable iff (!rst_ni || clear_i)
    breq_valid_i |-> (34'(breq_i.col_first) + 34'(breq_i.col_count) - 34'd1) * 34'd4 < 34'(cols_i);
  endproperty
  assert property (p_breq_inside);

  property p_rows_below_k;
    @(posedge clk_i) disable iff (!rst_ni || clear_i) breq_valid_i |-> breq_i.kmask != '0;
  endproperty
  assert property (p_rows_below_k);
`endif

endmodule
