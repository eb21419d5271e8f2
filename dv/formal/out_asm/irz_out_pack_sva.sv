module irz_out_pack_sva #(
    parameter int unsigned EntryBytes = 4,
    parameter irz_pkg::irz_region_e Region = irz_pkg::RegionOut0,
    localparam int unsigned EntryW = 8 * EntryBytes
) (
    input logic                               clk_i,
    input logic                               rst_ni,
    input logic                               clear_i,
    input logic                               entry_valid_i,
    input logic                               entry_ready_i,
    input irz_pkg::axi_addr_t                 entry_addr_i,
    input logic                  [EntryW-1:0] entry_data_i,
    input logic                               drained_i,
    input logic                               beat_valid_i,
    input logic                               beat_ready_i,
    input irz_pkg::irz_wr_beat_t              beat_i,
    input logic                               cur_valid_i,
    input logic [irz_pkg::AxiAddrW-1:$clog2(irz_pkg::BeatBytes)] cur_beat_i,
    input logic [irz_pkg::BeatBytes/EntryBytes-1:0][EntryW-1:0] cur_data_i,
    input logic [irz_pkg::BeatBytes/EntryBytes-1:0] cur_lanes_i,
    input logic                  [         1:0] queue_count_i,
    input logic                               queue_read_i,
    input logic                               queue_write_i,
    input irz_pkg::irz_wr_beat_t              queue_next_i
);

  import irz_pkg::*;

  localparam int unsigned Lanes = BeatBytes / EntryBytes;
  localparam int unsigned LaneW = $clog2(Lanes);
  localparam int unsigned EntryShift = $clog2(EntryBytes);
  localparam int unsigned BeatShift = $clog2(BeatBytes);

  logic                    started_q;
  axi_addr_t               next_in_q;
  axi_addr_t               next_out_q;
  logic                    take;
  logic                    fire;
  logic      [Lanes-1:0]   lanes;
  logic      [LaneW-1:0]   low_lane;
  logic      [LaneW-1:0]   high_lane;
  logic      [Lanes-1:0]   expect_lanes;
  axi_addr_t               beat_end;
  logic                    whole_entries;
  logic                    data_ok;

  assign take = entry_valid_i && entry_ready_i && !clear_i;
  assign fire = beat_valid_i && beat_ready_i && !clear_i;

  // entries taken and entries written since the last clear
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      started_q  <= 1'b0;
      next_in_q  <= '0;
      next_out_q <= '0;
    end else if (clear_i) begin
      started_q <= 1'b0;
    end else begin
      if (take) begin
        started_q <= 1'b1;
        next_in_q <= entry_addr_i + axi_addr_t'(EntryBytes);
        if (!started_q) begin
          next_out_q <= entry_addr_i;
        end
      end
      if (fire) begin
        next_out_q <= beat_end;
      end
    end
  end

  // strobed lanes of a beat, a run that starts at the next entry owed
  always_comb begin
    low_lane = '0;
    high_lane = '0;
    whole_entries = 1'b1;
    for (int lane = Lanes - 1; lane >= 0; lane--) begin
      lanes[lane] = beat_i.strb[lane*EntryBytes];
      if (lanes[lane]) begin
        low_lane = LaneW'(lane);
      end
    end
    for (int lane = 0; lane < Lanes; lane++) begin
      if (lanes[lane]) begin
        high_lane = LaneW'(lane);
      end
      if (beat_i.strb[lane*EntryBytes+:EntryBytes] != {EntryBytes{lanes[lane]}}) begin
        whole_entries = 1'b0;
      end
    end
    expect_lanes = '0;
    for (int lane = 0; lane < Lanes; lane++) begin
      if ((LaneW'(lane) >= low_lane) && (LaneW'(lane) <= high_lane)) begin
        expect_lanes[lane] = 1'b1;
      end
    end
    beat_end = {beat_i.addr[AxiAddrW-1:BeatShift], BeatShift'(0)} +
               ((axi_addr_t'(high_lane) + 1'b1) << EntryShift);
  end

  // the proof drives every entry with its own address as data, the testbench keeps what it took
`ifdef FORMAL
  // beat shape and the span of entries it holds, with every entry carrying its own address
  function automatic logic beat_sound(irz_wr_beat_t beat);
    logic [Lanes-1:0] run;
    logic             seen;
    logic             ended;
    beat_sound = (beat.addr[BeatShift-1:0] == '0) && (beat.region == Region) &&
                 (beat.len == '0) && beat.last;
    seen  = 1'b0;
    ended = 1'b0;
    for (int lane = 0; lane < Lanes; lane++) begin
      run[lane] = beat.strb[lane*EntryBytes];
      if (beat.strb[lane*EntryBytes+:EntryBytes] != {EntryBytes{run[lane]}}) begin
        beat_sound = 1'b0;
      end
      if (run[lane]) begin
        if (ended) begin
          beat_sound = 1'b0;
        end
        seen = 1'b1;
        if (beat.data[lane*EntryW+:EntryW] !=
            EntryW'({beat.addr[AxiAddrW-1:BeatShift], LaneW'(lane), EntryShift'(0)})) begin
          beat_sound = 1'b0;
        end
      end else if (seen) begin
        ended = 1'b1;
      end
    end
    if (!seen) begin
      beat_sound = 1'b0;
    end
  endfunction

  function automatic axi_addr_t span_start(logic [AxiAddrW-1:BeatShift] beat, logic [Lanes-1:0] run);
    span_start = {beat, BeatShift'(0)};
    for (int lane = Lanes - 1; lane >= 0; lane--) begin
      if (run[lane]) begin
        span_start = {beat, LaneW'(lane), EntryShift'(0)};
      end
    end
  endfunction

  function automatic axi_addr_t span_end(logic [AxiAddrW-1:BeatShift] beat, logic [Lanes-1:0] run);
    span_end = {beat, BeatShift'(0)};
    for (int lane = 0; lane < Lanes; lane++) begin
      if (run[lane]) begin
        span_end = {beat, BeatShift'(0)} + ((axi_addr_t'(lane) + 1'b1) << EntryShift);
      end
    end
  endfunction

  function automatic logic [Lanes-1:0] lanes_of(irz_wr_beat_t beat);
    for (int lane = 0; lane < Lanes; lane++) begin
      lanes_of[lane] = beat.strb[lane*EntryBytes];
    end
  endfunction

  irz_wr_beat_t cur_beat;
  axi_addr_t    chain_head;
  axi_addr_t    chain_next;
  axi_addr_t    chain_cur;
  logic         cur_sound;

  always_comb begin
    cur_beat = '0;
    cur_beat.addr = {cur_beat_i, BeatShift'(0)};
    cur_beat.region = Region;
    cur_beat.last = 1'b1;
    cur_beat.data = cur_data_i;
    for (int lane = 0; lane < Lanes; lane++) begin
      cur_beat.strb[lane*EntryBytes+:EntryBytes] = {EntryBytes{cur_lanes_i[lane]}};
    end
    cur_sound  = beat_sound(cur_beat);
    chain_head = span_end(beat_i.addr[AxiAddrW-1:BeatShift], lanes_of(beat_i));
    chain_next = span_end(queue_next_i.addr[AxiAddrW-1:BeatShift], lanes_of(queue_next_i));
    chain_cur  = next_out_q;
    if (queue_count_i >= 2'd1) begin
      chain_cur = chain_head;
    end
    if (queue_count_i == 2'd2) begin
      chain_cur = chain_next;
    end
  end

  // the entries owed, from the queue head through the open beat, make the checks inductive
  always_comb begin
    if (rst_ni && !clear_i) begin
      assert (queue_count_i <= 2'd2);
      assert (queue_write_i == (queue_read_i ^ queue_count_i[0]));
      assert (beat_valid_i == (queue_count_i != '0));
      if (!started_q) begin
        assert ((queue_count_i == '0) && !cur_valid_i);
      end else begin
        assert ((next_in_q[EntryShift-1:0] == '0) && (next_out_q[EntryShift-1:0] == '0));
        assert (next_out_q <= next_in_q);
        if (queue_count_i == 2'd2) begin
          assert (beat_sound(queue_next_i));
          assert (span_start(queue_next_i.addr[AxiAddrW-1:BeatShift], lanes_of(queue_next_i)) ==
                  chain_head);
        end
        if (cur_valid_i) begin
          assert (cur_sound);
          assert (span_start(cur_beat_i, cur_lanes_i) == chain_cur);
          assert (span_end(cur_beat_i, cur_lanes_i) == next_in_q);
        end else begin
          assert (chain_cur == next_in_q);
        end
      end
    end
  end

  always_comb begin
    data_ok = 1'b1;
    for (int lane = 0; lane < Lanes; lane++) begin
      if (lanes[lane] && (beat_i.data[lane*EntryW+:EntryW] !=
                          EntryW'({beat_i.addr[AxiAddrW-1:BeatShift], LaneW'(lane), EntryShift'(0)}))) begin
        data_ok = 1'b0;
      end
    end
  end

  always_comb begin
    if (rst_ni && !clear_i) begin
      if (beat_valid_i) begin
        assert (started_q && (lanes != '0) && whole_entries);
        assert (lanes == expect_lanes);
        assert (data_ok);
        assert ({beat_i.addr[AxiAddrW-1:BeatShift], low_lane, EntryShift'(0)} == next_out_q);
        assert (beat_end <= next_in_q);
        assert (beat_i.addr[BeatShift-1:0] == '0);
        assert ((beat_i.region == Region) && (beat_i.len == '0) && beat_i.last);
      end
      if (drained_i && started_q) begin
        assert (next_out_q == next_in_q);
      end
    end
  end
`else
  logic [EntryW-1:0] taken_data[axi_addr_t];

  always @(posedge clk_i) begin
    if (!rst_ni || clear_i) begin
      taken_data.delete();
    end else if (take) begin
      taken_data[entry_addr_i] = entry_data_i;
    end
  end

  always_comb begin
    data_ok = 1'b1;
    for (int lane = 0; lane < Lanes; lane++) begin
      axi_addr_t lane_addr;
      lane_addr = {beat_i.addr[AxiAddrW-1:BeatShift], LaneW'(lane), EntryShift'(0)};
      if (lanes[lane] && (!taken_data.exists(lane_addr) ||
                          (taken_data[lane_addr] != beat_i.data[lane*EntryW+:EntryW]))) begin
        data_ok = 1'b0;
      end
    end
  end

  beat_has_entries_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni || clear_i)
      beat_valid_i |-> started_q && lanes != '0 && whole_entries && lanes == expect_lanes);
  beat_data_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni || clear_i) beat_valid_i |-> data_ok);
  beat_starts_at_next_entry_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni || clear_i)
      beat_valid_i |-> {beat_i.addr[AxiAddrW-1:BeatShift], low_lane, EntryShift'(0)} == next_out_q);
  beat_taken_entries_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni || clear_i)
      beat_valid_i |-> beat_end <= next_in_q);
  beat_shape_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni || clear_i)
      beat_valid_i |-> beat_i.addr[BeatShift-1:0] == '0 && beat_i.region == Region &&
      beat_i.len == '0 && beat_i.last);
  drained_all_written_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni || clear_i)
      drained_i && started_q |-> next_out_q == next_in_q);
`endif

endmodule
