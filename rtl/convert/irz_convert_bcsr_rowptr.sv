module irz_convert_bcsr_rowptr #(
    parameter int unsigned EntryW = 33
) (
    input  logic                              clk_i,
    input  logic                              rst_ni,
    input  logic                              start_i,
    input  logic                              clear_i,
    input  logic                              halt_i,
    // only m, the source row pointer base and nnz are used
    /* verilator lint_off UNUSEDSIGNAL */
    input  irz_pkg::irz_cmd_t                 cmd_i,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic                              err_valid_o,
    output irz_pkg::axi_addr_t                err_addr_o,
    output logic                              req_valid_o,
    output irz_pkg::irz_rd_req_t              req_o,
    input  logic                              req_grant_i,
    input  logic                              beat_valid_i,
    input  irz_pkg::axi_data_t                beat_i,
    output logic                              row_valid_o,
    output logic                 [       1:0] row_lane_o,
    output logic                 [EntryW-1:0] row_first_o,
    output logic                 [EntryW-1:0] row_end_o,
    input  logic                              row_ready_i,
    output logic                              busy_o
);

  import irz_pkg::*;

  localparam int unsigned BufBeats = 8;
  localparam int unsigned EntriesPerBeat = BeatBytes / 8;
  localparam int unsigned PosW = $clog2(EntriesPerBeat);

  logic                               active_q;
  logic                               fetch_q;
  logic                               hold_q;
  logic      [            EntryW-1:0] entry_q;
  axi_addr_t                          entry_addr_q;
  logic      [                  63:0] prev_q;
  logic      [                   1:0] lane_q;
  logic      [                   1:0] pad_q;
  logic                               row_valid_q;
  logic      [                   1:0] row_lane_q;
  logic      [            EntryW-1:0] row_first_q;
  logic      [            EntryW-1:0] row_end_q;
  logic      [            EntryW-1:0] entry_end_q;

  logic                               fetch_take;
  logic                               buf_valid;
  logic                               buf_pop;
  axi_data_t                          buf_data;
  /* verilator lint_off UNUSEDSIGNAL */
  logic                               buf_in_ready;
  logic      [$clog2(BufBeats+1)-1:0] buf_count;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                               walker_busy;
  logic      [              PosW-1:0] entry_pos;
  logic      [                  63:0] entry_value;
  logic                               out_free;
  logic                               walk;
  logic                               last_entry;
  logic                               bad_first;
  logic                               bad_order;
  logic                               bad_last;
  logic                               bad;
  logic                               over_nnz;
  logic                               emit;
  logic                               pad_emit;

  // one read stream over the m + 1 entries
  irz_convert_bcsr_walk #(
      .BufBeats(BufBeats),
      .EntryW  (EntryW)
  ) u_walk (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .clear_i    (clear_i),
      .halt_i     (halt_i),
      .base_i     (cmd_i.desc.a_rowptr),
      .shift_i    (2'd3),
      .row_valid_i(fetch_q),
      .row_take_o (fetch_take),
      .row_first_i('0),
      .row_end_i  (entry_end_q),
      .req_valid_o(req_valid_o),
      .req_o      (req_o),
      .req_grant_i(req_grant_i),
      .beat_pop_i (buf_pop),
      .busy_o     (walker_busy)
  );

  irz_fifo_ram #(
      .T    (axi_data_t),
      .Depth(BufBeats)
  ) u_buf (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (clear_i),
      .in_valid_i (beat_valid_i),
      .in_ready_o (buf_in_ready),
      .in_data_i  (beat_i),
      .out_valid_o(buf_valid),
      .out_ready_i(buf_pop),
      .out_data_o (buf_data),
      .count_o    (buf_count)
  );

  // entry walk and checks
  assign entry_pos = entry_addr_q[3+:PosW];
  assign entry_value = buf_data[64*entry_pos+:64];
  assign last_entry = (entry_q == EntryW'(cmd_i.desc.m));
  assign out_free = !row_valid_q || row_ready_i;
  assign walk = active_q && !halt_i && buf_valid && out_free;
  assign buf_pop = walk && ((entry_pos == PosW'(EntriesPerBeat - 1)) || last_entry);

  assign bad_first = (entry_q == '0) && (entry_value != '0);
  assign bad_order = (entry_q != '0) && (entry_value < prev_q);
  assign bad_last = last_entry && (entry_value != cmd_i.desc.a_nnz);
  assign bad = bad_first || bad_order || bad_last;
  assign over_nnz = entry_value > cmd_i.desc.a_nnz;

  // an entry above nnz is never handed on, but the walk still reaches the entry that fails
  assign emit = walk && (entry_q != '0) && !bad && !hold_q && !over_nnz;

  // lanes past m get empty rows so every lane closes the last block row
  assign pad_emit = !active_q && (pad_q != '0) && !halt_i && out_free;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      active_q <= 1'b0;
      fetch_q <= 1'b0;
      hold_q <= 1'b0;
      entry_q <= '0;
      lane_q <= '0;
      pad_q <= '0;
      row_valid_q <= 1'b0;
    end else if (clear_i && !start_i) begin
      active_q <= 1'b0;
      fetch_q <= 1'b0;
      hold_q <= 1'b0;
      pad_q <= '0;
      row_valid_q <= 1'b0;
    end else if (start_i) begin
      active_q <= 1'b1;
      fetch_q <= 1'b1;
      hold_q <= 1'b0;
      entry_q <= '0;
      lane_q <= '0;
      pad_q <= '0;
      row_valid_q <= 1'b0;
    end else begin
      if (fetch_take) begin
        fetch_q <= 1'b0;
      end
      if (row_valid_q && row_ready_i) begin
        row_valid_q <= 1'b0;
      end
      if (walk) begin
        entry_q <= entry_q + 1'b1;
        if (last_entry && !bad) begin
          active_q <= 1'b0;
          pad_q <= 2'd0 - cmd_i.desc.m[1:0];
        end
        if (over_nnz) begin
          hold_q <= 1'b1;
        end
      end
      if (emit || pad_emit) begin
        row_valid_q <= 1'b1;
        lane_q <= lane_q + 1'b1;
      end
      if (pad_emit) begin
        pad_q <= pad_q - 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (start_i) begin
      entry_addr_q <= cmd_i.desc.a_rowptr;
      entry_end_q <= EntryW'(cmd_i.desc.m) + 1'b1;
      prev_q <= '0;
    end else if (walk) begin
      entry_addr_q <= entry_addr_q + 64'd8;
      prev_q <= entry_value;
    end
    if (emit) begin
      row_lane_q  <= lane_q;
      row_first_q <= EntryW'(prev_q);
      row_end_q   <= EntryW'(entry_value);
    end else if (pad_emit) begin
      row_lane_q  <= lane_q;
      row_first_q <= EntryW'(cmd_i.desc.a_nnz);
      row_end_q   <= EntryW'(cmd_i.desc.a_nnz);
    end
  end

  assign err_valid_o = walk && bad;
  assign err_addr_o = entry_addr_q;
  assign row_valid_o = row_valid_q;
  assign row_lane_o = row_lane_q;
  assign row_first_o = row_first_q;
  assign row_end_o = row_end_q;
  assign busy_o = active_q || (pad_q != '0) || row_valid_q || walker_busy;

`ifndef SYNTHESIS
  beat_has_room_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) beat_valid_i |-> buf_in_ready);
  row_hold_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni || clear_i)
      row_valid_o && !row_ready_i |=> row_valid_o && $stable(
      row_first_o
  ) && $stable(
      row_lane_o
  ));
  row_in_range_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      row_valid_o |-> (row_first_o <= row_end_o) &&
      (row_end_o <= EntryW'(cmd_i.desc.a_nnz)));
`endif

endmodule
