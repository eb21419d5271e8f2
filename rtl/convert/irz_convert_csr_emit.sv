module irz_convert_csr_emit #(
    parameter type emit_pass_t = logic
) (
    input  logic                       clk_i,
    input  logic                       rst_ni,
    input  logic                       start_i,
    // dimensions, type, cap and destination bases are used here
    /* verilator lint_off UNUSEDSIGNAL */
    input  irz_pkg::irz_cmd_t          cmd_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                       kill_i,
    input  logic                       halt_i,
    input  logic                       pass_valid_i,
    output logic                       pass_ready_o,
    input  emit_pass_t                 pass_i,
    input  logic                       idx_valid_i,
    output logic                       idx_pop_o,
    input  irz_pkg::axi_data_t         idx_i,
    input  logic                       val_valid_i,
    output logic                       val_pop_o,
    input  irz_pkg::axi_data_t         val_i,
    output logic                       err_valid_o,
    output irz_pkg::irz_err_t          err_o,
    output logic                       rowptr_valid_o,
    input  logic                       rowptr_ready_i,
    output irz_pkg::axi_addr_t         rowptr_addr_o,
    output logic               [ 63:0] rowptr_data_o,
    output logic                       colidx_valid_o,
    input  logic                       colidx_ready_i,
    output irz_pkg::axi_addr_t         colidx_addr_o,
    output logic               [  4:0] colidx_bytes_o,
    output logic               [127:0] colidx_data_o,
    output logic                       value_valid_o,
    input  logic                       value_ready_i,
    output irz_pkg::axi_addr_t         value_addr_o,
    output logic               [  5:0] value_bytes_o,
    output logic               [255:0] value_data_o,
    output logic                       done_o,
    output logic               [ 63:0] count_o,
    output logic                       overflow_o
);

  import irz_pkg::*;

  localparam int unsigned Cols = 4;
  localparam int unsigned SliceW = Cols * 64;
  localparam int unsigned RowCountW = DimW;

  typedef logic [Cols-1:0][63:0] elems_t;
  typedef logic [Cols-1:0][31:0] cols_t;

  // command constants
  irz_dtype_e                 dtype_q;
  logic       [     DimW-1:0] rows_q;
  logic       [     DimW-1:0] kb_last_q;
  logic       [     DimW-1:0] kb_q;
  logic       [     Cols-1:0] edge_mask_q;
  logic                       running_q;
  logic                       halted_q;

  // walk state inside a pass
  logic                       walk_busy_q;
  logic       [  BlkIdxW-1:0] walk_left_q;
  logic       [          3:0] walk_lane_q;
  logic       [          1:0] walk_slot_q;
  logic       [          1:0] walk_r_q;
  axi_addr_t                  walk_addr_q;

  logic                       advance;
  logic                       src_valid;
  logic       [  BlkIdxW-1:0] src_left;
  logic       [          3:0] src_lane;
  logic       [          1:0] src_slot;
  logic       [          1:0] src_r;
  axi_addr_t                  src_addr;
  logic                       empty_pass;
  logic                       last_block;
  logic                       step;
  logic                       val_last_slot;
  logic       [   SliceW-1:0] slice;

  // check stage
  logic                       e1_valid_q;
  logic                       e1_block_q;
  logic                       e1_row_end_q;
  logic                       e1_first_q;
  logic       [         31:0] e1_col_q;
  logic       [   SliceW-1:0] e1_slice_q;
  axi_addr_t                  e1_addr_q;
  logic       [         31:0] prev_col_q;
  elems_t                     e1_elems;
  logic       [     Cols-1:0] nonzero;
  logic       [     Cols-1:0] col_mask;
  logic                       bad_range;
  logic                       bad_order;
  logic                       bad_col;

  // compact stage
  logic                       e2_valid_q;
  logic                       e2_row_end_q;
  logic       [     Cols-1:0] e2_keep_q;
  elems_t                     e2_elems_q;
  cols_t                      e2_cols_q;
  elems_t                     packed_elems;
  cols_t                      packed_cols;
  logic       [          2:0] kept;
  logic       [          2:0] written;
  logic       [         63:0] count_q;
  logic       [         63:0] room_q;
  logic                       overflow_q;
  logic       [         63:0] count_next;
  logic       [RowCountW-1:0] rows_done_q;
  axi_addr_t                  rowptr_addr_q;
  axi_addr_t                  colidx_addr_q;
  axi_addr_t                  value_addr_q;
  logic       [        255:0] value_bytes;
  logic       [          2:0] elem_shift;

  // packer inputs
  logic                       rp_valid_q;
  axi_addr_t                  rp_addr_q;
  logic       [         63:0] rp_data_q;
  logic                       ix_valid_q;
  axi_addr_t                  ix_addr_q;
  logic       [          4:0] ix_bytes_q;
  logic       [        127:0] ix_data_q;
  logic                       vl_valid_q;
  axi_addr_t                  vl_addr_q;
  logic       [          5:0] vl_bytes_q;
  logic       [        255:0] vl_data_q;

  assign elem_shift = elem_shift_in(dtype_q);

  // the whole pipeline holds while a packer refuses its entry
  assign advance = !((rp_valid_q && !rowptr_ready_i) || (ix_valid_q && !colidx_ready_i) ||
                     (vl_valid_q && !value_ready_i));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      running_q <= 1'b0;
      halted_q  <= 1'b0;
    end else if (kill_i) begin
      running_q <= 1'b0;
      halted_q  <= 1'b0;
    end else if (start_i) begin
      running_q <= 1'b1;
      halted_q  <= 1'b0;
    end else begin
      if (halt_i || (e1_valid_q && e1_block_q && bad_col && advance)) begin
        halted_q <= 1'b1;
      end
      if (done_o) begin
        running_q <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (start_i) begin
      dtype_q <= irz_dtype_e'(cmd_i.desc.dtype);
      rows_q <= cmd_i.desc.m;
      kb_q <= DimW'(cmd_i.kb);
      kb_last_q <= DimW'(cmd_i.kb) - 1'b1;
      case (cmd_i.desc.k[1:0])
        2'd1: edge_mask_q <= 4'b0001;
        2'd2: edge_mask_q <= 4'b0011;
        2'd3: edge_mask_q <= 4'b0111;
        default: edge_mask_q <= 4'b1111;
      endcase
    end
  end

  // pass walk
  assign src_valid = walk_busy_q || pass_valid_i;
  assign src_left = walk_busy_q ? walk_left_q : pass_i.count;
  assign src_lane = walk_busy_q ? walk_lane_q : pass_i.lane;
  assign src_slot = walk_busy_q ? walk_slot_q : pass_i.slot;
  assign src_r = walk_busy_q ? walk_r_q : pass_i.r;
  assign src_addr = walk_busy_q ? walk_addr_q : pass_i.idx_addr;
  assign empty_pass = !walk_busy_q && (pass_i.count == '0);
  assign last_block = (src_left == BlkIdxW'(1));

  assign step = running_q && !halted_q && !halt_i && advance && src_valid &&
                (empty_pass || (idx_valid_i && val_valid_i));
  assign pass_ready_o = step && !walk_busy_q;

  always_comb begin
    case (dtype_q)
      TypeBf16: val_last_slot = src_slot[0];
      TypeInt8: val_last_slot = (src_slot == 2'd3);
      default:  val_last_slot = 1'b1;
    endcase
  end
  assign idx_pop_o = step && !empty_pass && ((src_lane == 4'd15) || last_block);
  assign val_pop_o = step && !empty_pass && (val_last_slot || last_block);

  // element row src_r of the block in the head value beat
  always_comb begin
    case (dtype_q)
      TypeFp64: slice = val_i[256*src_r[0]+:256];
      TypeFp32: slice = SliceW'(val_i[128*src_r+:128]);
      TypeBf16: slice = SliceW'(val_i[256*src_slot[0]+64*src_r+:64]);
      default:  slice = SliceW'(val_i[128*src_slot+32*src_r+:32]);
    endcase
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      walk_busy_q <= 1'b0;
      e1_valid_q  <= 1'b0;
    end else if (kill_i || start_i) begin
      walk_busy_q <= 1'b0;
      e1_valid_q  <= 1'b0;
    end else if (advance) begin
      e1_valid_q <= step;
      if (step) begin
        walk_busy_q <= !empty_pass && !last_block;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (advance && step) begin
      walk_left_q <= src_left - 1'b1;
      walk_lane_q <= src_lane + 1'b1;
      walk_slot_q <= src_slot + 1'b1;
      walk_r_q <= src_r;
      walk_addr_q <= src_addr + 64'd4;
      e1_block_q <= !empty_pass;
      e1_row_end_q <= empty_pass || last_block;
      e1_first_q <= !walk_busy_q;
      e1_col_q <= idx_i[32*src_lane+:32];
      e1_slice_q <= slice;
      e1_addr_q <= src_addr;
    end
  end

  // index checks and element filter
  always_comb begin
    for (int unsigned c = 0; c < Cols; c++) begin
      case (dtype_q)
        TypeFp64: e1_elems[c] = e1_slice_q[64*c+:64];
        TypeFp32: e1_elems[c] = 64'(e1_slice_q[32*c+:32]);
        TypeBf16: e1_elems[c] = 64'(e1_slice_q[16*c+:16]);
        default:  e1_elems[c] = 64'(e1_slice_q[8*c+:8]);
      endcase
      case (dtype_q)
        TypeFp64: nonzero[c] = (e1_elems[c][62:0] != '0);
        TypeFp32: nonzero[c] = (e1_elems[c][30:0] != '0);
        TypeBf16: nonzero[c] = (e1_elems[c][14:0] != '0);
        default:  nonzero[c] = (e1_elems[c][7:0] != '0);
      endcase
    end
  end

  assign bad_range = (e1_col_q >= kb_q);
  assign bad_order = !e1_first_q && (e1_col_q <= prev_col_q);
  assign bad_col   = bad_range || bad_order;
  assign col_mask  = (e1_col_q == kb_last_q) ? edge_mask_q : 4'b1111;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      e2_valid_q <= 1'b0;
      err_valid_o <= 1'b0;
      err_o <= '{code: StatusOk, addr: '0};
    end else if (kill_i || start_i) begin
      e2_valid_q  <= 1'b0;
      err_valid_o <= 1'b0;
    end else begin
      err_valid_o <= 1'b0;
      if (advance) begin
        e2_valid_q <= e1_valid_q && !(e1_block_q && bad_col) && !halted_q;
        if (e1_valid_q && e1_block_q && bad_col && !halted_q) begin
          err_valid_o <= 1'b1;
          err_o <= '{code: StatusBadColidx, addr: e1_addr_q};
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (advance && e1_valid_q) begin
      e2_row_end_q <= e1_row_end_q;
      e2_keep_q <= e1_block_q ? (nonzero & col_mask) : '0;
      e2_elems_q <= e1_elems;
      for (int unsigned c = 0; c < Cols; c++) begin
        e2_cols_q[c] <= {e1_col_q[29:0], 2'(c)};
      end
      if (e1_block_q) begin
        prev_col_q <= e1_col_q;
      end
    end
  end

  // compaction
  always_comb begin
    logic [2:0] slot;
    packed_elems = '0;
    packed_cols = '0;
    slot = '0;
    for (int unsigned c = 0; c < Cols; c++) begin
      if (e2_keep_q[c]) begin
        packed_elems[slot[1:0]] = e2_elems_q[c];
        packed_cols[slot[1:0]] = e2_cols_q[c];
        slot = slot + 1'b1;
      end
    end
    kept = slot;
  end

  // elements past cap are counted but not written
  assign written = ((room_q[63:3] != '0) || (room_q[2:0] >= kept)) ? kept : room_q[2:0];
  assign count_next = count_q + 64'(kept);

  always_comb begin
    value_bytes = '0;
    for (int unsigned s = 0; s < Cols; s++) begin
      case (dtype_q)
        TypeFp64: value_bytes[64*s+:64] = packed_elems[s];
        TypeFp32: value_bytes[32*s+:32] = packed_elems[s][31:0];
        TypeBf16: value_bytes[16*s+:16] = packed_elems[s][15:0];
        default:  value_bytes[8*s+:8] = packed_elems[s][7:0];
      endcase
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rp_valid_q <= 1'b0;
      ix_valid_q <= 1'b0;
      vl_valid_q <= 1'b0;
      count_q <= '0;
      room_q <= '0;
      overflow_q <= 1'b0;
      rows_done_q <= '0;
    end else if (kill_i) begin
      rp_valid_q <= 1'b0;
      ix_valid_q <= 1'b0;
      vl_valid_q <= 1'b0;
    end else if (start_i) begin
      // row pointer entry 0 leaves first
      rp_valid_q <= 1'b1;
      ix_valid_q <= 1'b0;
      vl_valid_q <= 1'b0;
      count_q <= '0;
      room_q <= cmd_i.desc.cap;
      overflow_q <= 1'b0;
      rows_done_q <= '0;
    end else if (advance) begin
      rp_valid_q <= e2_valid_q && e2_row_end_q;
      ix_valid_q <= e2_valid_q && (written != '0);
      vl_valid_q <= e2_valid_q && (written != '0);
      if (e2_valid_q) begin
        count_q <= count_next;
        room_q  <= room_q - 64'(written);
        if (written != kept) begin
          overflow_q <= 1'b1;
        end
        if (e2_row_end_q) begin
          rows_done_q <= rows_done_q + 1'b1;
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (start_i) begin
      rp_addr_q <= cmd_i.desc.c_rowptr;
      rp_data_q <= '0;
      rowptr_addr_q <= cmd_i.desc.c_rowptr + 64'd8;
      colidx_addr_q <= cmd_i.desc.c_colidx;
      value_addr_q <= cmd_i.desc.c_values;
    end else if (advance && e2_valid_q) begin
      rp_addr_q  <= rowptr_addr_q;
      rp_data_q  <= count_next;
      ix_addr_q  <= colidx_addr_q;
      ix_bytes_q <= {written, 2'd0};
      ix_data_q  <= packed_cols;
      vl_addr_q  <= value_addr_q;
      vl_bytes_q <= 6'(written) << elem_shift;
      vl_data_q  <= value_bytes;
      if (e2_row_end_q) begin
        rowptr_addr_q <= rowptr_addr_q + 64'd8;
      end
      colidx_addr_q <= colidx_addr_q + 64'({written, 2'd0});
      value_addr_q  <= value_addr_q + 64'(6'(written) << elem_shift);
    end
  end

  // entries leave together, so a packer never sees one twice while another stalls
  assign rowptr_valid_o = rp_valid_q && advance && !kill_i;
  assign rowptr_addr_o = rp_addr_q;
  assign rowptr_data_o = rp_data_q;
  assign colidx_valid_o = ix_valid_q && advance && !kill_i;
  assign colidx_addr_o = ix_addr_q;
  assign colidx_bytes_o = ix_bytes_q;
  assign colidx_data_o = ix_data_q;
  assign value_valid_o = vl_valid_q && advance && !kill_i;
  assign value_addr_o = vl_addr_q;
  assign value_bytes_o = vl_bytes_q;
  assign value_data_o = vl_data_q;

  assign done_o = running_q && (rows_done_q == rows_q) && !rp_valid_q && !ix_valid_q && !vl_valid_q;
  assign count_o = count_q;
  assign overflow_o = overflow_q;

`ifndef SYNTHESIS
  pass_hold_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni || kill_i || start_i)
      pass_valid_i && !pass_ready_o |=> pass_valid_i && $stable(
      pass_i
  ));
  pop_with_data_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      (idx_pop_o |-> idx_valid_i) and (val_pop_o |-> val_valid_i));
  written_within_kept_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) written <= kept);
  nothing_past_cap_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni || kill_i)
      e2_valid_q && (written != '0) |-> count_q < cmd_i.desc.cap);
  rows_bounded_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni || kill_i)
      running_q |-> rows_done_q <= rows_q);
  count_never_decreases_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni || kill_i || start_i) !$past(
      start_i
  ) |-> count_q >= $past(
      count_q
  ));
  overflow_is_count_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni || kill_i || start_i)
      running_q |-> overflow_q == (count_q > cmd_i.desc.cap));
`endif

endmodule
