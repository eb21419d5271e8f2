module irz_accum_drain #(
    parameter irz_pkg::irz_cfg_t Cfg = irz_pkg::IrzDefaultCfg,
    localparam int unsigned HalfSlots = Cfg.AccumBlocks / 2,
    localparam int unsigned SlotW = $clog2(HalfSlots),
    localparam int unsigned LogW = $clog2(SlotW + 1),
    localparam int unsigned GroupBits = (HalfSlots < 64) ? HalfSlots : 64,
    localparam int unsigned NumGroups = HalfSlots / GroupBits
) (
    input  logic                                             clk_i,
    input  logic                                             rst_ni,
    input  logic                                             flush_i,
    input  logic                                             fp64_i,
    input  logic                                             int8_i,
    input  logic                                             symbolic_i,
    input  logic                                             spmm_i,
    // in-range edges of C
    input  logic                    [  irz_pkg::BlkDimW-1:0] last_row_i,
    input  logic                    [  irz_pkg::BlkDimW-1:0] last_col_i,
    input  logic                    [                   3:0] row_tail_i,
    input  logic                    [                   3:0] col_tail_i,
    // window of the half to drain, held from start to done
    input  logic                                             start_i,
    // the half, first_panel and fifo fields are not needed here
    // verilator lint_off UNUSEDSIGNAL
    input  irz_pkg::irz_gemm_win_t                           win_i,
    // verilator lint_on UNUSEDSIGNAL
    input  logic                    [              LogW-1:0] plog_i,
    input  logic                    [         HalfSlots-1:0] written_i,
    input  logic                    [         NumGroups-1:0] summary_i,
    output logic                                             done_o,
    output logic                                             busy_o,
    // ram read, data one cycle later
    output logic                                             rd_valid_o,
    output logic                    [             SlotW-1:0] rd_slot_o,
    input  logic                    [irz_pkg::AccBlockW-1:0] rd_block_i,
    // drained blocks and row ends
    output logic                                             cblk_valid_o,
    input  logic                                             cblk_ready_i,
    output irz_pkg::irz_gemm_cblk_t                          cblk_o
);

  import irz_pkg::*;

  localparam int unsigned BitW = $clog2(GroupBits);
  localparam int unsigned GroupW = $clog2(NumGroups);
  localparam int unsigned PtrW = GroupW + 1;
  localparam int unsigned RowW = WinRowsW;
  // three records stay under the flow's limit for an inferred memory
  localparam int unsigned FifoDepth = 3;
  localparam int unsigned FifoCountW = $clog2(FifoDepth + 1);
  localparam int unsigned Elem32W = 32;
  localparam int unsigned Elem64W = 64;

  if (NumGroups < 2) begin : gen_size_check
    $error("irz_accum_drain: a half needs at least two slot groups");
  end

  localparam int unsigned Chunks = GroupBits / 8;
  localparam int unsigned ChunkW = $clog2(Chunks);

  if (GroupBits % 8 != 0 || Chunks < 2) begin : gen_group_check
    $error("irz_accum_drain: slot groups are whole bytes, at least two");
  end

  // lowest set bit, first the byte and then the bit, so the search stays shallow
  function automatic logic [BitW-1:0] lowest_bit(logic [GroupBits-1:0] word);
    logic [Chunks-1:0] any;
    logic [ChunkW-1:0] chunk;
    logic [7:0] bits;
    logic [2:0] low;
    for (int c = 0; c < int'(Chunks); c++) begin
      any[c] = |word[c*8+:8];
    end
    chunk = '0;
    for (int c = int'(Chunks) - 1; c >= 0; c--) begin
      if (any[c]) begin
        chunk = ChunkW'(c);
      end
    end
    bits = word[chunk*8+:8];
    low  = '0;
    for (int b = 7; b >= 0; b--) begin
      if (bits[b]) begin
        low = 3'(b);
      end
    end
    return {chunk, low};
  endfunction

  logic active_q;
  logic last_panel_q;
  logic [RowW-1:0] rows_q;
  logic [RowW-1:0] cur_row_q;
  logic [PtrW-1:0] group_ptr_q;
  logic buf_valid_q;
  logic [GroupW-1:0] buf_group_q;
  logic [GroupBits-1:0] buf_word_q;
  logic [GroupW-1:0] cur_group_q;
  logic [GroupBits-1:0] cur_word_q;
  logic s1_valid_q;
  logic s2_valid_q;
  logic [FifoCountW-1:0] fifo_count;
  logic credit;
  logic sparse_scan;
  logic dense_q;

  // a record leaving this cycle frees its entry for the read issued now
  assign credit = (32'(fifo_count) + 32'(s1_valid_q) + 32'(s2_valid_q)) <
      (FifoDepth + 32'(cblk_valid_o & cblk_ready_i));

  // next group with written slots
  logic [NumGroups-1:0] ahead;
  logic group_found;
  logic [GroupW-1:0] group_next;

  always_comb begin
    group_found = 1'b0;
    group_next  = '0;
    for (int unsigned g = 0; g < NumGroups; g++) begin
      ahead[g] = summary_i[g] & (PtrW'(g) >= group_ptr_q);
    end
    for (int unsigned g = 0; g < NumGroups; g++) begin
      if (!group_found && ahead[g]) begin
        group_found = 1'b1;
        group_next  = GroupW'(g);
      end
    end
  end

  // next slot of the current group
  logic [BitW-1:0] bit_next;
  logic [GroupBits-1:0] cur_rest;
  logic [SlotW-1:0] slot_next;
  logic [RowW-1:0] slot_row;
  logic cur_valid;
  logic boundary;

  assign cur_valid = sparse_scan & (cur_word_q != '0);
  assign bit_next  = lowest_bit(cur_word_q);
  assign cur_rest  = cur_word_q & ~(GroupBits'(1) << bit_next);
  assign slot_next = {cur_group_q, bit_next};
  assign slot_row  = RowW'(slot_next >> plog_i);
  assign boundary  = last_panel_q & (slot_row != cur_row_q);

  // dense scan of every panel column, one row after another
  logic dense_tail_q;
  logic [RowW-1:0] dense_row_q;
  logic [SlotW-1:0] dense_col_q;
  logic [SlotW-1:0] dense_last_q;
  logic [SlotW-1:0] dense_slot;
  logic dense_row_last;
  logic dense_col_last;
  logic emit_dense;
  logic dense_finish;

  assign sparse_scan = active_q & ~dense_q;
  assign dense_slot = (SlotW'(dense_row_q) << plog_i) | dense_col_q;
  assign dense_row_last = (dense_row_q == rows_q - 1'b1);
  assign dense_col_last = (dense_col_q == dense_last_q);
  assign emit_dense = dense_q & ~dense_tail_q & credit;
  assign dense_finish = dense_row_last & ((emit_dense & dense_col_last & ~last_panel_q) |
      (dense_q & dense_tail_q & credit));

  // last panel column inside C, taken from the window itself because plog_i still follows the
  // previous half in the start cycle
  logic [LogW-1:0] start_plog;
  logic [BlkDimW-1:0] start_span;
  logic [SlotW-1:0] start_last;

  assign start_plog = LogW'(SlotW) - LogW'(fp64_i) - LogW'(win_i.wlog);
  assign start_span = last_col_i - win_i.col_base;
  assign start_last = ((start_span >> start_plog) != '0) ?
      ~(SlotW'({SlotW{1'b1}}) << start_plog) : SlotW'(start_span);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      dense_q <= 1'b0;
      dense_tail_q <= 1'b0;
      dense_row_q <= '0;
      dense_col_q <= '0;
      dense_last_q <= '0;
    end else if (flush_i) begin
      dense_q <= 1'b0;
      dense_tail_q <= 1'b0;
    end else if (start_i) begin
      dense_q <= spmm_i;
      dense_tail_q <= 1'b0;
      dense_row_q <= '0;
      dense_col_q <= '0;
      dense_last_q <= start_last;
    end else if (dense_q) begin
      if (dense_finish) begin
        dense_q <= 1'b0;
      end
      if (emit_dense) begin
        dense_col_q <= dense_col_last ? '0 : dense_col_q + 1'b1;
        if (dense_col_last) begin
          if (last_panel_q) begin
            dense_tail_q <= 1'b1;
          end else begin
            dense_row_q <= dense_row_q + 1'b1;
          end
        end
      end
      if (dense_tail_q && credit) begin
        dense_tail_q <= 1'b0;
        dense_row_q  <= dense_row_q + 1'b1;
      end
    end
  end

  // scan actions
  logic emit_block;
  logic emit_scan;
  logic emit_row_end;
  logic take_buf;
  logic load_buf;
  logic exhausted;
  logic finish;

  assign exhausted = sparse_scan & (cur_word_q == '0) & ~buf_valid_q & ~group_found;
  assign emit_scan = cur_valid & ~boundary & credit;
  assign emit_row_end = credit & ((cur_valid & boundary) |
      (exhausted & last_panel_q & (cur_row_q != rows_q)) | (dense_q & dense_tail_q));
  assign emit_block = emit_scan | emit_dense;
  assign finish = (exhausted & (~last_panel_q | (cur_row_q == rows_q))) | dense_finish;
  assign take_buf = sparse_scan & buf_valid_q & ((cur_word_q == '0) | (emit_scan & (cur_rest == '0)));
  assign load_buf = sparse_scan & group_found & (~buf_valid_q | take_buf);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      active_q <= 1'b0;
      last_panel_q <= 1'b0;
      rows_q <= '0;
      cur_row_q <= '0;
      group_ptr_q <= '0;
      buf_valid_q <= 1'b0;
      cur_word_q <= '0;
    end else if (flush_i) begin
      active_q <= 1'b0;
      buf_valid_q <= 1'b0;
      cur_word_q <= '0;
    end else if (start_i) begin
      active_q <= 1'b1;
      last_panel_q <= win_i.last_panel;
      rows_q <= win_i.rows;
      cur_row_q <= '0;
      group_ptr_q <= '0;
      buf_valid_q <= 1'b0;
      cur_word_q <= '0;
    end else if (active_q) begin
      if (finish) begin
        active_q <= 1'b0;
      end
      if (emit_row_end) begin
        cur_row_q <= cur_row_q + 1'b1;
      end
      if (take_buf) begin
        cur_word_q <= buf_word_q;
      end else if (emit_scan) begin
        cur_word_q <= cur_rest;
      end
      if (load_buf) begin
        buf_valid_q <= 1'b1;
        group_ptr_q <= PtrW'(group_next) + 1'b1;
      end else if (take_buf) begin
        buf_valid_q <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (load_buf) begin
      buf_word_q  <= written_i[group_next*GroupBits+:GroupBits];
      buf_group_q <= group_next;
    end
    if (take_buf) begin
      cur_group_q <= buf_group_q;
    end
  end

  assign done_o = finish & ~flush_i;
  assign rd_valid_o = (emit_scan | (emit_dense & written_i[dense_slot])) & ~flush_i;
  assign rd_slot_o = dense_q ? dense_slot : slot_next;

  // record stages
  logic s1_block_q;
  logic s1_written_q;
  logic [RowW-1:0] s1_row_q;
  logic [SlotW-1:0] s1_col_q;
  logic [BlkDimW-1:0] row0_q;
  logic [BlkDimW-1:0] col_base_q;
  logic [SlotW-1:0] col_mask;

  assign col_mask = ~(SlotW'({SlotW{1'b1}}) << plog_i);

  always_ff @(posedge clk_i) begin
    if (start_i) begin
      row0_q <= win_i.row0;
      col_base_q <= win_i.col_base;
    end
    if (emit_block || emit_row_end) begin
      s1_block_q   <= emit_block;
      s1_written_q <= emit_scan | written_i[dense_slot];
      if (dense_q) begin
        s1_row_q <= dense_row_q;
        s1_col_q <= dense_col_q;
      end else begin
        s1_row_q <= emit_block ? slot_row : cur_row_q;
        s1_col_q <= slot_next & col_mask;
      end
    end
  end

  logic s2_block_q;
  logic [BlkDimW-1:0] s2_row_q;
  logic [BlkDimW-1:0] s2_col_q;
  logic [AccBlockW-1:0] s2_data_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s1_valid_q <= 1'b0;
      s2_valid_q <= 1'b0;
    end else if (flush_i) begin
      s1_valid_q <= 1'b0;
      s2_valid_q <= 1'b0;
    end else begin
      s1_valid_q <= emit_block | emit_row_end;
      s2_valid_q <= s1_valid_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (s1_valid_q) begin
      s2_block_q <= s1_block_q;
      s2_row_q   <= row0_q + BlkDimW'(s1_row_q);
      s2_col_q   <= col_base_q + BlkDimW'(s1_col_q);
      s2_data_q  <= s1_written_q ? rd_block_i : '0;
    end
  end

  // zero-block drop over in-range elements
  logic [3:0] row_in;
  logic [3:0] col_in;
  logic [15:0] elem_zero;
  logic all_zero;
  logic keep;
  irz_gemm_cblk_t record;

  assign row_in = (s2_row_q == last_row_i) ? row_tail_i : 4'hF;
  assign col_in = (s2_col_q == last_col_i) ? col_tail_i : 4'hF;

  always_comb begin
    for (int unsigned e = 0; e < 16; e++) begin
      if (!row_in[e/4] || !col_in[e%4]) begin
        elem_zero[e] = 1'b1;
      end else if (fp64_i) begin
        elem_zero[e] = (s2_data_q[e*Elem64W+:Elem64W-1] == '0);
      end else if (int8_i) begin
        elem_zero[e] = (s2_data_q[e*Elem32W+:Elem32W] == '0);
      end else begin
        elem_zero[e] = (s2_data_q[e*Elem32W+:Elem32W-1] == '0);
      end
    end
  end

  assign all_zero = &elem_zero;
  assign keep = ~s2_block_q | symbolic_i | spmm_i | ~all_zero;

  assign record.row = s2_row_q;
  assign record.col = s2_block_q ? s2_col_q : '0;
  assign record.sum = (s2_block_q && !symbolic_i) ? s2_data_q : '0;
  assign record.block = s2_block_q;
  assign record.row_end = ~s2_block_q;

  logic fifo_ready;

  irz_fifo #(
      .T    (irz_gemm_cblk_t),
      .Depth(FifoDepth)
  ) u_out_fifo (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (flush_i),
      .in_valid_i (s2_valid_q & keep),
      .in_ready_o (fifo_ready),
      .in_data_i  (record),
      .out_valid_o(cblk_valid_o),
      .out_ready_i(cblk_ready_i),
      .out_data_o (cblk_o),
      .count_o    (fifo_count)
  );

  assign busy_o = active_q | s1_valid_q | s2_valid_q | cblk_valid_o;

`ifndef SYNTHESIS
  // credits cover every record in the stages, so the fifo never refuses one
  fifo_has_room_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) s2_valid_q |-> fifo_ready);
  start_when_idle_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) start_i |-> !active_q);
  one_emit_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !(emit_block && emit_row_end));
  emitted_slot_written_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) emit_scan |-> written_i[slot_next]);
  dense_only_for_spmm_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) dense_q |-> spmm_i && active_q);
  dense_panel_below_nb_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      start_i && spmm_i |-> win_i.col_base <= last_col_i);
  dense_one_record_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !(emit_dense && dense_tail_q));
  rows_in_order_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      cur_valid && boundary |-> slot_row > cur_row_q);
  row_in_window_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) emit_scan |-> slot_row < rows_q);
  cblk_hold_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni || flush_i)
      cblk_valid_o && !cblk_ready_i |=> cblk_valid_o && $stable(
      cblk_o
  ));
`endif

endmodule
