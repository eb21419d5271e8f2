module irz_out_asm_sva (
    input logic                               clk_i,
    input logic                               rst_ni,
    input logic                               cmd_start_i,
    input irz_pkg::irz_cmd_t                  cmd_i,
    input logic                               kill_i,
    input logic                               active_i,
    input logic                               take_i,
    input irz_pkg::irz_gemm_cblk_t            cblk_i,
    input logic                               rowptr_push_i,
    input irz_pkg::axi_addr_t                 rowptr_addr_i,
    input logic               [         63:0] rowptr_data_i,
    input logic                               colidx_push_i,
    input irz_pkg::axi_addr_t                 colidx_addr_i,
    input logic               [         31:0] colidx_data_i,
    input logic                               value_push_i,
    input irz_pkg::axi_addr_t                 value_addr_i,
    input logic               [irz_pkg::CountW-1:0] count_i,
    input logic               [irz_pkg::CountW-1:0] room_i,
    input logic                               init_i,
    input logic                               symbolic_i,
    input logic                               wide_i,
    input logic               [irz_pkg::BlkDimW:0] rows_done_i
);

  import irz_pkg::*;

  typedef logic [CountW-1:0] index_t;

  logic               running_q;
  logic               checking;
  index_t             rows_q;
  index_t             kept_q;
  logic [63:0]        last_rowptr_q;
  logic [31:0]        last_colidx_q;
  logic               row_open_q;
  index_t             in_rows_q;
  logic               in_open_q;
  logic [31:0]        in_last_q;
  logic               symbolic;
  logic               wide;
  axi_addr_t          rowptr_expect;
  axi_addr_t          colidx_expect;
  axi_addr_t          value_expect;

  assign checking = rst_ni && running_q && !kill_i && !cmd_start_i;
  assign symbolic = irz_opcode_e'(cmd_i.desc.opcode) == OpSymbolic;
  assign wide = irz_dtype_e'(cmd_i.desc.dtype) == TypeFp64;
  assign rowptr_expect = cmd_i.desc.c_rowptr + (axi_addr_t'(rows_q) << 3);
  assign colidx_expect = cmd_i.desc.c_colidx + (axi_addr_t'(kept_q) << 2);
  assign value_expect = cmd_i.desc.c_values + (axi_addr_t'(kept_q) << (wide ? 7 : 6));

  // entries handed to the packers since the command started
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      running_q     <= 1'b0;
      rows_q        <= '0;
      kept_q        <= '0;
      last_rowptr_q <= '0;
      last_colidx_q <= '0;
      row_open_q    <= 1'b0;
      in_rows_q     <= '0;
      in_open_q     <= 1'b0;
      in_last_q     <= '0;
    end else if (cmd_start_i) begin
      running_q     <= (irz_opcode_e'(cmd_i.desc.opcode) == OpSpgemm) || symbolic;
      rows_q        <= '0;
      kept_q        <= '0;
      last_rowptr_q <= '0;
      row_open_q    <= 1'b0;
      in_rows_q     <= '0;
      in_open_q     <= 1'b0;
    end else if (kill_i) begin
      running_q <= 1'b0;
    end else begin
      if (running_q && !active_i) begin
        running_q <= 1'b0;
      end
      if (rowptr_push_i) begin
        rows_q        <= rows_q + 1'b1;
        last_rowptr_q <= rowptr_data_i;
        row_open_q    <= 1'b0;
      end
      if (colidx_push_i) begin
        kept_q        <= kept_q + 1'b1;
        last_colidx_q <= colidx_data_i;
        row_open_q    <= 1'b1;
      end
      if (take_i && cblk_i.block) begin
        in_open_q <= 1'b1;
        in_last_q <= 32'(cblk_i.col);
      end
      if (take_i && cblk_i.row_end) begin
        in_rows_q <= in_rows_q + 1'b1;
        in_open_q <= 1'b0;
      end
    end
  end

`ifdef FORMAL
  // the c records arrive row by row with rising columns, and no row end follows the last row
  always_comb begin
    if (checking && take_i) begin
      assume (cblk_i.block != cblk_i.row_end);
      if (cblk_i.block && in_open_q) begin
        assume (32'(cblk_i.col) > in_last_q);
      end
      if (cblk_i.row_end) begin
        assume (in_rows_q < index_t'(cmd_i.mb));
      end
    end
  end

  // the counts behind the entries, which make the properties inductive
  always_comb begin
    if (checking) begin
      assert (in_rows_q == index_t'(rows_done_i));
      assert (in_rows_q <= index_t'(cmd_i.mb));
      assert (symbolic_i == symbolic);
      assert (wide_i == wide);
      assert (kept_q <= count_i);
      if (init_i) begin
        assert ((count_i == '0) && (kept_q == '0) && (in_rows_q == '0));
        assert (!in_open_q && !row_open_q);
      end
      if (!symbolic && (room_i != '0)) begin
        assert (kept_q == count_i);
        assert (row_open_q == in_open_q);
        assert (!row_open_q || (last_colidx_q == in_last_q));
      end
    end
  end

  always_comb begin
    if (checking) begin
      assert (last_rowptr_q <= count_i);
      assert (symbolic ? (kept_q == '0) : (kept_q <= cmd_i.desc.cap));
      assert (symbolic || (room_i == cmd_i.desc.cap - kept_q));
      assert (rows_q == index_t'(rows_done_i) + index_t'(!init_i));
      assert (rowptr_addr_i == rowptr_expect);
      assert (colidx_addr_i == colidx_expect);
      assert (value_addr_i == value_expect);
      if (rowptr_push_i) begin
        assert (rows_q <= index_t'(cmd_i.mb));
        assert ((rows_q != '0) || (rowptr_data_i == '0));
        assert (rowptr_data_i >= last_rowptr_q);
      end
      if (colidx_push_i) begin
        assert (!symbolic && (kept_q < cmd_i.desc.cap));
        assert (!row_open_q || (colidx_data_i > last_colidx_q));
      end
      assert (value_push_i == colidx_push_i);
    end
  end
`else
  count_covers_rowptr_a :
  assert property (@(posedge clk_i) checking |-> last_rowptr_q <= count_i);
  kept_within_cap_a :
  assert property (@(posedge clk_i)
      checking |-> (symbolic ? (kept_q == '0) : (kept_q <= cmd_i.desc.cap)));
  room_matches_kept_a :
  assert property (@(posedge clk_i)
      checking && !symbolic |-> room_i == cmd_i.desc.cap - kept_q);
  rows_match_pushes_a :
  assert property (@(posedge clk_i)
      checking |-> rows_q == index_t'(rows_done_i) + index_t'(!init_i));
  rowptr_address_a :
  assert property (@(posedge clk_i) checking |-> rowptr_addr_i == rowptr_expect);
  colidx_address_a :
  assert property (@(posedge clk_i) checking |-> colidx_addr_i == colidx_expect);
  value_address_a :
  assert property (@(posedge clk_i) checking |-> value_addr_i == value_expect);
  rowptr_in_array_a :
  assert property (@(posedge clk_i) checking && rowptr_push_i |-> rows_q <= index_t'(cmd_i.mb));
  rowptr_starts_at_zero_a :
  assert property (@(posedge clk_i)
      checking && rowptr_push_i && rows_q == '0 |-> rowptr_data_i == '0);
  rowptr_not_decreasing_a :
  assert property (@(posedge clk_i)
      checking && rowptr_push_i |-> rowptr_data_i >= last_rowptr_q);
  colidx_below_cap_a :
  assert property (@(posedge clk_i)
      checking && colidx_push_i |-> !symbolic && kept_q < cmd_i.desc.cap);
  colidx_increasing_a :
  assert property (@(posedge clk_i)
      checking && colidx_push_i && row_open_q |-> colidx_data_i > last_colidx_q);
  value_with_colidx_a :
  assert property (@(posedge clk_i) checking |-> value_push_i == colidx_push_i);
`endif

endmodule
