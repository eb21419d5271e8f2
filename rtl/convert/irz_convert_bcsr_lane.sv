module irz_convert_bcsr_lane #(
    parameter int unsigned EntryW = irz_convert_bcsr_pkg::SourceEntryW,
    parameter int unsigned BufBeats = 64,
    parameter int unsigned IdxCreditBeats = 32
) (
    input  logic                                           clk_i,
    input  logic                                           rst_ni,
    input  logic                                           clear_i,
    input  logic                                           halt_i,
    input  irz_pkg::axi_addr_t                             colidx_base_i,
    input  irz_pkg::axi_addr_t                             value_base_i,
    input  logic                              [       1:0] value_shift_i,
    input  logic                              [      31:0] cols_i,
    // element rows of this lane
    input  logic                                           row_valid_i,
    output logic                                           row_ready_o,
    input  logic                              [EntryW-1:0] row_first_i,
    input  logic                              [EntryW-1:0] row_end_i,
    // index stream
    output logic                                           idx_req_valid_o,
    output irz_pkg::irz_rd_req_t                           idx_req_o,
    input  logic                                           idx_req_grant_i,
    input  logic                                           idx_beat_valid_i,
    input  irz_pkg::axi_data_t                             idx_beat_i,
    // value stream
    output logic                                           val_req_valid_o,
    output irz_pkg::irz_rd_req_t                           val_req_o,
    input  logic                                           val_req_grant_i,
    input  logic                                           val_beat_valid_i,
    input  irz_pkg::axi_data_t                             val_beat_i,
    // checked entries, one row end marker per row
    output logic                                           entry_valid_o,
    output irz_convert_bcsr_pkg::lane_entry_t              entry_o,
    input  logic                                           entry_pop_i,
    output logic                                           err_valid_o,
    output irz_pkg::axi_addr_t                             err_addr_o,
    output logic                                           busy_o
);

  import irz_pkg::*;
  import irz_convert_bcsr_pkg::*;

  localparam int unsigned RowSlots = 8;
  localparam int unsigned SlotW = $clog2(RowSlots);
  localparam int unsigned EntryQueueDepth = 4;
  localparam int unsigned BeatLsb = $clog2(BeatBytes);
  localparam int unsigned IndexLsb = 2;

  typedef logic [SlotW:0] row_ptr_t;

  // row queue, read by both walkers and then by the extractor
  logic        [                   EntryW-1:0] slot_first_q       [RowSlots];
  logic        [                   EntryW-1:0] slot_end_q         [RowSlots];
  row_ptr_t                                    write_ptr_q;
  row_ptr_t                                    idx_ptr_q;
  row_ptr_t                                    val_ptr_q;
  row_ptr_t                                    take_ptr_q;

  // extractor
  logic                                        row_on_q;
  logic                                        row_start_q;
  logic        [                   EntryW-1:0] left_q;
  axi_addr_t                                   idx_addr_q;
  axi_addr_t                                   val_addr_q;

  // check stage
  logic                                        stage_valid_q;
  logic                                        stage_eor_q;
  logic                                        stage_start_q;
  logic        [                         31:0] stage_col_q;
  logic        [                         63:0] stage_value_q;
  axi_addr_t                                   stage_addr_q;
  logic        [                         31:0] prev_col_q;

  logic                                        idx_row_take;
  logic                                        val_row_take;
  logic                                        idx_walk_busy;
  logic                                        val_walk_busy;
  logic                                        idx_valid;
  logic                                        idx_pop;
  axi_data_t                                   idx_data;
  logic                                        val_valid;
  logic                                        val_pop;
  axi_data_t                                   val_data;
  /* verilator lint_off UNUSEDSIGNAL */
  logic                                        idx_in_ready;
  logic                                        val_in_ready;
  /* verilator lint_on UNUSEDSIGNAL */
  logic        [       $clog2(BufBeats+1)-1:0] idx_count;
  logic        [       $clog2(BufBeats+1)-1:0] val_count;
  logic                                        row_ready_for_take;
  logic                                        row_load;
  logic                                        stage_free;
  logic                                        emit_eor;
  logic                                        emit_entry;
  logic                                        last_of_row;
  logic                                        idx_beat_end;
  logic                                        val_beat_end;
  logic        [                         31:0] idx_word;
  logic        [                         63:0] val_word;
  logic                                        bad;
  logic                                        stage_push;
  logic                                        queue_ready;
  lane_entry_t                                 queue_in;
  logic        [$clog2(EntryQueueDepth+1)-1:0] queue_count;

  assign row_ready_o = (write_ptr_q - take_ptr_q) != row_ptr_t'(RowSlots);

  always_ff @(posedge clk_i) begin
    if (row_valid_i && row_ready_o) begin
      slot_first_q[write_ptr_q[SlotW-1:0]] <= row_first_i;
      slot_end_q[write_ptr_q[SlotW-1:0]]   <= row_end_i;
    end
  end

  // read walkers
  irz_convert_bcsr_walk #(
      .BufBeats(IdxCreditBeats),
      .EntryW  (EntryW)
  ) u_idx_walk (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .clear_i    (clear_i),
      .halt_i     (halt_i),
      .base_i     (colidx_base_i),
      .shift_i    (2'd2),
      .row_valid_i(idx_ptr_q != write_ptr_q),
      .row_take_o (idx_row_take),
      .row_first_i(slot_first_q[idx_ptr_q[SlotW-1:0]]),
      .row_end_i  (slot_end_q[idx_ptr_q[SlotW-1:0]]),
      .req_valid_o(idx_req_valid_o),
      .req_o      (idx_req_o),
      .req_grant_i(idx_req_grant_i),
      .beat_pop_i (idx_pop),
      .busy_o     (idx_walk_busy)
  );

  irz_convert_bcsr_walk #(
      .BufBeats(BufBeats),
      .EntryW  (EntryW)
  ) u_val_walk (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .clear_i    (clear_i),
      .halt_i     (halt_i),
      .base_i     (value_base_i),
      .shift_i    (value_shift_i),
      .row_valid_i(val_ptr_q != write_ptr_q),
      .row_take_o (val_row_take),
      .row_first_i(slot_first_q[val_ptr_q[SlotW-1:0]]),
      .row_end_i  (slot_end_q[val_ptr_q[SlotW-1:0]]),
      .req_valid_o(val_req_valid_o),
      .req_o      (val_req_o),
      .req_grant_i(val_req_grant_i),
      .beat_pop_i (val_pop),
      .busy_o     (val_walk_busy)
  );

  // beat buffers, filled only against the walkers' credits
  irz_fifo_ram #(
      .T    (axi_data_t),
      .Depth(BufBeats)
  ) u_idx_buf (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (clear_i),
      .in_valid_i (idx_beat_valid_i),
      .in_ready_o (idx_in_ready),
      .in_data_i  (idx_beat_i),
      .out_valid_o(idx_valid),
      .out_ready_i(idx_pop),
      .out_data_o (idx_data),
      .count_o    (idx_count)
  );

  irz_fifo_ram #(
      .T    (axi_data_t),
      .Depth(BufBeats)
  ) u_val_buf (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (clear_i),
      .in_valid_i (val_beat_valid_i),
      .in_ready_o (val_in_ready),
      .in_data_i  (val_beat_i),
      .out_valid_o(val_valid),
      .out_ready_i(val_pop),
      .out_data_o (val_data),
      .count_o    (val_count)
  );

  // extractor, which takes a row once both walkers have passed it
  assign row_ready_for_take = (take_ptr_q != idx_ptr_q) && (take_ptr_q != val_ptr_q);
  assign row_load = !row_on_q && row_ready_for_take && !halt_i;
  assign stage_free = !stage_valid_q || stage_push;
  assign last_of_row = (left_q == EntryW'(1));
  assign emit_eor = row_on_q && (left_q == '0) && stage_free && !halt_i;
  assign emit_entry = row_on_q && (left_q != '0) && idx_valid && val_valid && stage_free && !halt_i;

  assign idx_beat_end = (idx_addr_q[BeatLsb-1:IndexLsb] == '1);
  always_comb begin
    case (value_shift_i)
      2'd0: val_beat_end = (val_addr_q[BeatLsb-1:0] == '1);
      2'd1: val_beat_end = (val_addr_q[BeatLsb-1:1] == '1);
      2'd2: val_beat_end = (val_addr_q[BeatLsb-1:2] == '1);
      default: val_beat_end = (val_addr_q[BeatLsb-1:3] == '1);
    endcase
  end
  assign idx_pop  = emit_entry && (idx_beat_end || last_of_row);
  assign val_pop  = emit_entry && (val_beat_end || last_of_row);

  assign idx_word = idx_data[32*idx_addr_q[BeatLsb-1:IndexLsb]+:32];
  always_comb begin
    case (value_shift_i)
      2'd0: val_word = 64'(val_data[8*val_addr_q[BeatLsb-1:0]+:8]);
      2'd1: val_word = 64'(val_data[16*val_addr_q[BeatLsb-1:1]+:16]);
      2'd2: val_word = 64'(val_data[32*val_addr_q[BeatLsb-1:2]+:32]);
      default: val_word = val_data[64*val_addr_q[BeatLsb-1:3]+:64];
    endcase
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      write_ptr_q <= '0;
      idx_ptr_q <= '0;
      val_ptr_q <= '0;
      take_ptr_q <= '0;
      row_on_q <= 1'b0;
      row_start_q <= 1'b0;
      left_q <= '0;
      stage_valid_q <= 1'b0;
    end else if (clear_i) begin
      write_ptr_q <= '0;
      idx_ptr_q <= '0;
      val_ptr_q <= '0;
      take_ptr_q <= '0;
      row_on_q <= 1'b0;
      stage_valid_q <= 1'b0;
    end else begin
      if (row_valid_i && row_ready_o) begin
        write_ptr_q <= write_ptr_q + 1'b1;
      end
      if (idx_row_take) begin
        idx_ptr_q <= idx_ptr_q + 1'b1;
      end
      if (val_row_take) begin
        val_ptr_q <= val_ptr_q + 1'b1;
      end
      if (row_load) begin
        take_ptr_q <= take_ptr_q + 1'b1;
        row_on_q <= 1'b1;
        row_start_q <= 1'b1;
        left_q <= slot_end_q[take_ptr_q[SlotW-1:0]] - slot_first_q[take_ptr_q[SlotW-1:0]];
      end else if (emit_eor) begin
        row_on_q <= 1'b0;
      end else if (emit_entry) begin
        row_start_q <= 1'b0;
        left_q <= left_q - 1'b1;
      end
      if (emit_eor || emit_entry) begin
        stage_valid_q <= 1'b1;
      end else if (stage_push) begin
        stage_valid_q <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (row_load) begin
      idx_addr_q <= colidx_base_i + (axi_addr_t'(slot_first_q[take_ptr_q[SlotW-1:0]]) << 2);
      val_addr_q <= value_base_i +
          (axi_addr_t'(slot_first_q[take_ptr_q[SlotW-1:0]]) << value_shift_i);
    end else if (emit_entry) begin
      idx_addr_q <= idx_addr_q + 64'd4;
      val_addr_q <= val_addr_q + (64'd1 << value_shift_i);
    end
    if (emit_eor || emit_entry) begin
      stage_eor_q   <= emit_eor;
      stage_start_q <= row_start_q;
      stage_col_q   <= idx_word;
      stage_value_q <= val_word;
      stage_addr_q  <= idx_addr_q;
    end
    if (stage_push && !stage_eor_q) begin
      prev_col_q <= stage_col_q;
    end
  end

  // column checks
  assign bad = !stage_eor_q && ((stage_col_q >= cols_i) ||
      (!stage_start_q && (stage_col_q <= prev_col_q)));
  // a bad entry may still enter the queue, because the halt it raises reaches the merge first
  assign stage_push = stage_valid_q && queue_ready && !halt_i;

  assign queue_in = '{
          eor: stage_eor_q,
          bcol: stage_col_q[31:2],
          sub: stage_col_q[1:0],
          value: stage_value_q
      };

  irz_fifo #(
      .T    (lane_entry_t),
      .Depth(EntryQueueDepth)
  ) u_entries (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (clear_i),
      .in_valid_i (stage_push),
      .in_ready_o (queue_ready),
      .in_data_i  (queue_in),
      .out_valid_o(entry_valid_o),
      .out_ready_i(entry_pop_i),
      .out_data_o (entry_o),
      .count_o    (queue_count)
  );

  assign err_valid_o = stage_valid_q && bad && !halt_i;
  assign err_addr_o = stage_addr_q;
  assign busy_o = (write_ptr_q != take_ptr_q) || row_on_q || stage_valid_q ||
      (queue_count != '0) || idx_walk_busy || val_walk_busy || (idx_count != '0) ||
      (val_count != '0);

`ifndef SYNTHESIS
  idx_beat_has_room_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) idx_beat_valid_i |-> idx_in_ready);
  val_beat_has_room_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) val_beat_valid_i |-> val_in_ready);
  walkers_behind_writer_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      ((write_ptr_q - idx_ptr_q) <= row_ptr_t'(RowSlots)) &&
      ((idx_ptr_q - take_ptr_q) <= row_ptr_t'(RowSlots)) &&
      ((val_ptr_q - take_ptr_q) <= row_ptr_t'(RowSlots)));
  pop_needs_entry_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) entry_pop_i |-> entry_valid_o);
`endif

endmodule
