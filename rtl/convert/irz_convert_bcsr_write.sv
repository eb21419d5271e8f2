module irz_convert_bcsr_write (
    input  logic                                    clk_i,
    input  logic                                    rst_ni,
    input  logic                                    start_i,
    input  logic                                    clear_i,
    input  logic                                    halt_i,
    // type, cap, mb and the destination bases are used here
    /* verilator lint_off UNUSEDSIGNAL */
    input  irz_pkg::irz_cmd_t                       cmd_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                                    rec_valid_i,
    output logic                                    rec_ready_o,
    input  irz_convert_bcsr_pkg::block_rec_t        rec_i,
    // row pointer and index beats, taken by either write port
    output logic                             [ 1:0] src_valid_o,
    input  logic                             [ 1:0] src_ready_i,
    output irz_pkg::irz_wr_beat_t                   src_beat_o    [2],
    // value queues, two per write port
    output logic                             [ 3:0] value_push_o,
    output irz_pkg::irz_wr_beat_t                   value_beat_o  [4],
    input  logic                             [ 3:0] value_ready_i,
    input  logic                             [ 3:0] value_empty_i,
    input  logic                             [ 1:0] port_idle_i,
    output logic                                    done_o,
    output logic                             [63:0] count_o,
    output logic                                    cap_overflow_o
);

  import irz_pkg::*;
  import irz_convert_bcsr_pkg::*;

  localparam int unsigned SrcRowptr = 0;
  localparam int unsigned SrcColidx = 1;
  localparam int unsigned RowCountW = BlkDimW + 1;

  logic                      active_q;
  logic                      init_q;
  logic                      finish_q;
  logic      [          1:0] shift_q;
  logic      [RowCountW-1:0] rows_left_q;
  logic      [   CountW-1:0] count_q;
  logic      [   CountW-1:0] room_q;
  logic                      overflow_q;
  axi_addr_t                 rowptr_addr_q;
  axi_addr_t                 colidx_addr_q;
  axi_addr_t                 value_addr_q;

  logic                      keep;
  logic                      need_value;
  logic                      need_colidx;
  logic                      can_take;
  logic                      others_ready;
  logic                      take;
  logic                      rowptr_valid;
  logic                      rowptr_ready;
  logic      [   CountW-1:0] count_next;
  logic                      colidx_ready;
  logic                      value_ready;
  logic                      rowptr_drained;
  logic                      colidx_drained;
  logic                      value_drained;

  // one record per cycle
  assign keep = (room_q != '0);
  assign need_value = rec_i.block && keep;
  assign need_colidx = rec_i.block && keep;
  assign others_ready = active_q && !init_q && !finish_q && !halt_i &&
      (!need_colidx || colidx_ready) && (!rec_i.row_end || rowptr_ready);
  assign can_take = others_ready && (!need_value || value_ready);
  assign rec_ready_o = can_take;
  assign take = rec_valid_i && can_take;
  assign count_next = count_q + CountW'(rec_i.block);

  // row pointer entry 0 goes out first
  assign rowptr_valid = active_q && !halt_i && (init_q || (take && rec_i.row_end));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      active_q <= 1'b0;
      init_q <= 1'b0;
      finish_q <= 1'b0;
      count_q <= '0;
      overflow_q <= 1'b0;
      shift_q <= '0;
      rows_left_q <= '0;
      room_q <= '0;
    end else if (start_i) begin
      active_q <= 1'b1;
      init_q <= 1'b1;
      finish_q <= 1'b0;
      count_q <= '0;
      overflow_q <= 1'b0;
      shift_q <= 2'd3 - 2'(cmd_i.desc.dtype);
      rows_left_q <= RowCountW'(cmd_i.mb);
      room_q <= cmd_i.desc.cap;
    end else if (clear_i) begin
      active_q <= 1'b0;
      init_q   <= 1'b0;
      finish_q <= 1'b0;
    end else begin
      if (init_q && rowptr_ready && !halt_i) begin
        init_q <= 1'b0;
      end
      if (take) begin
        count_q <= count_next;
        if (rec_i.block && !keep) begin
          overflow_q <= 1'b1;
        end
        if (rec_i.row_end) begin
          rows_left_q <= rows_left_q - 1'b1;
        end
        if (rec_i.block && keep) begin
          room_q <= room_q - 1'b1;
        end
        if (rec_i.row_end && (rows_left_q == RowCountW'(1))) begin
          finish_q <= 1'b1;
        end
      end
      if (finish_q && rowptr_drained && colidx_drained && value_drained && (&port_idle_i)) begin
        active_q <= 1'b0;
        finish_q <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (start_i) begin
      rowptr_addr_q <= cmd_i.desc.c_rowptr;
      colidx_addr_q <= cmd_i.desc.c_colidx;
      value_addr_q  <= cmd_i.desc.c_values;
    end else begin
      if (init_q && rowptr_ready && !halt_i) begin
        rowptr_addr_q <= rowptr_addr_q + 64'd8;
      end
      if (take) begin
        if (rec_i.row_end) begin
          rowptr_addr_q <= rowptr_addr_q + 64'd8;
        end
        if (rec_i.block && keep) begin
          colidx_addr_q <= colidx_addr_q + 64'd4;
          value_addr_q  <= value_addr_q + (64'd16 << shift_q);
        end
      end
    end
  end

  // packers
  irz_out_pack #(
      .EntryBytes(8),
      .Region    (RegionOut0)
  ) u_rowptr (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .clear_i      (clear_i),
      .entry_valid_i(rowptr_valid),
      .entry_ready_o(rowptr_ready),
      .entry_addr_i (rowptr_addr_q),
      .entry_data_i (init_q ? 64'd0 : count_next),
      .drain_i      (finish_q),
      .drained_o    (rowptr_drained),
      .beat_valid_o (src_valid_o[SrcRowptr]),
      .beat_ready_i (src_ready_i[SrcRowptr]),
      .beat_o       (src_beat_o[SrcRowptr])
  );

  irz_out_pack #(
      .EntryBytes(4),
      .Region    (RegionOut1)
  ) u_colidx (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .clear_i      (clear_i),
      .entry_valid_i(take && need_colidx),
      .entry_ready_o(colidx_ready),
      .entry_addr_i (colidx_addr_q),
      .entry_data_i (32'(rec_i.bcol)),
      .drain_i      (finish_q),
      .drained_o    (colidx_drained),
      .beat_valid_o (src_valid_o[SrcColidx]),
      .beat_ready_i (src_ready_i[SrcColidx]),
      .beat_o       (src_beat_o[SrcColidx])
  );

  irz_convert_bcsr_vpack u_value (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .clear_i      (clear_i),
      .shift_i      (shift_q),
      .block_valid_i(rec_valid_i && others_ready && need_value),
      .block_ready_o(value_ready),
      .block_addr_i (value_addr_q),
      .block_data_i (rec_i.data),
      .drain_i      (finish_q),
      .drained_o    (value_drained),
      .queue_push_o (value_push_o),
      .queue_ready_i(value_ready_i),
      .queue_empty_i(value_empty_i),
      .queue_beat_o (value_beat_o)
  );

  assign done_o = active_q && finish_q && rowptr_drained && colidx_drained && value_drained &&
      (&port_idle_i);
  assign count_o = count_q;
  assign cap_overflow_o = overflow_q;

`ifndef SYNTHESIS
  rec_take_in_row_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni || clear_i) take |-> rows_left_q != '0);
  overflow_matches_count_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni || start_i)
      active_q |-> overflow_q == (count_q > cmd_i.desc.cap));
`endif

endmodule
