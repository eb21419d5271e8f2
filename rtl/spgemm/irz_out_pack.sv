module irz_out_pack #(
    parameter int unsigned EntryBytes = 4,
    parameter irz_pkg::irz_region_e Region = irz_pkg::RegionOut0
) (
    input  logic                                     clk_i,
    input  logic                                     rst_ni,
    input  logic                                     clear_i,
    input  logic                                     entry_valid_i,
    output logic                                     entry_ready_o,
    input  irz_pkg::axi_addr_t                       entry_addr_i,
    input  logic                  [8*EntryBytes-1:0] entry_data_i,
    input  logic                                     drain_i,
    output logic                                     drained_o,
    output logic                                     beat_valid_o,
    input  logic                                     beat_ready_i,
    output irz_pkg::irz_wr_beat_t                    beat_o
);

  import irz_pkg::*;

  localparam int unsigned Lanes = BeatBytes / EntryBytes;
  localparam int unsigned LaneW = $clog2(Lanes);
  localparam int unsigned EntryShift = $clog2(EntryBytes);
  localparam int unsigned BeatShift = $clog2(BeatBytes);
  localparam int unsigned QueueDepth = 2;

  logic                                                      cur_valid_q;
  logic         [    AxiAddrW-1:BeatShift]                   cur_beat_q;
  logic         [               Lanes-1:0][8*EntryBytes-1:0] cur_data_q;
  logic         [               Lanes-1:0]                   cur_lanes_q;

  logic         [    AxiAddrW-1:BeatShift]                   entry_beat;
  logic         [               LaneW-1:0]                   entry_lane;
  logic                                                      other_beat;
  logic                                                      push_valid;
  logic                                                      push_ready;
  irz_wr_beat_t                                              push_beat;
  logic                                                      take;
  logic                                                      spill;
  logic                                                      drain_now;
  logic         [$clog2(QueueDepth+1)-1:0]                   queue_count;

  assign entry_beat = entry_addr_i[AxiAddrW-1:BeatShift];
  assign entry_lane = entry_addr_i[BeatShift-1:EntryShift];
  assign other_beat = cur_valid_q && (entry_beat != cur_beat_q);

  // a new beat pushes the open one out first
  assign spill = entry_valid_i && other_beat;
  assign entry_ready_o = !other_beat || push_ready;
  assign take = entry_valid_i && entry_ready_o;
  assign drain_now = drain_i && !entry_valid_i && cur_valid_q;

  assign push_valid = spill || drain_now;

  always_comb begin
    push_beat = '0;
    push_beat.addr = {cur_beat_q, BeatShift'(0)};
    push_beat.len = '0;
    push_beat.region = Region;
    push_beat.data = cur_data_q;
    for (int unsigned lane = 0; lane < Lanes; lane++) begin
      push_beat.strb[lane*EntryBytes+:EntryBytes] = {EntryBytes{cur_lanes_q[lane]}};
    end
    push_beat.last = 1'b1;
  end

  // open beat
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cur_valid_q <= 1'b0;
      cur_lanes_q <= '0;
    end else if (clear_i) begin
      cur_valid_q <= 1'b0;
      cur_lanes_q <= '0;
    end else if (take) begin
      cur_valid_q <= 1'b1;
      if (other_beat || !cur_valid_q) begin
        cur_lanes_q <= Lanes'(1) << entry_lane;
      end else begin
        cur_lanes_q <= cur_lanes_q | (Lanes'(1) << entry_lane);
      end
    end else if (drain_now && push_ready) begin
      cur_valid_q <= 1'b0;
      cur_lanes_q <= '0;
    end
  end

  always_ff @(posedge clk_i) begin
    if (take) begin
      cur_beat_q <= entry_beat;
      cur_data_q[entry_lane] <= entry_data_i;
    end
  end

  irz_fifo #(
      .T    (irz_wr_beat_t),
      .Depth(QueueDepth)
  ) u_queue (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (clear_i),
      .in_valid_i (push_valid),
      .in_ready_o (push_ready),
      .in_data_i  (push_beat),
      .out_valid_o(beat_valid_o),
      .out_ready_i(beat_ready_i),
      .out_data_o (beat_o),
      .count_o    (queue_count)
  );

  assign drained_o = !cur_valid_q && (queue_count == '0);

`ifndef SYNTHESIS
  entry_hold_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni || clear_i)
      entry_valid_i && !entry_ready_o |=> entry_valid_i && $stable(
      entry_addr_i
  ));
  entry_aligned_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      entry_valid_i |-> entry_addr_i[EntryShift-1:0] == '0);
  lanes_with_beat_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) cur_valid_q |-> cur_lanes_q != '0);
`endif

endmodule
