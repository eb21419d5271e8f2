module irz_convert_csr_pack #(
    parameter  int unsigned InBytes  = 32,
    localparam int unsigned InCountW = $clog2(InBytes + 1)
) (
    input  logic                                  clk_i,
    input  logic                                  rst_ni,
    input  logic                                  clear_i,
    input  irz_pkg::irz_region_e                  region_i,
    input  logic                                  in_valid_i,
    output logic                                  in_ready_o,
    input  irz_pkg::axi_addr_t                    in_addr_i,
    input  logic                  [ InCountW-1:0] in_bytes_i,
    input  logic                  [8*InBytes-1:0] in_data_i,
    input  logic                                  drain_i,
    output logic                                  drained_o,
    output logic                                  beat_valid_o,
    input  logic                                  beat_ready_i,
    output irz_pkg::irz_wr_beat_t                 beat_o
);

  import irz_pkg::*;

  localparam int unsigned BeatShift = $clog2(BeatBytes);
  localparam int unsigned WindowBytes = BeatBytes + InBytes;
  localparam int unsigned QueueDepth = 2;

  typedef logic [AxiAddrW-1:BeatShift] beat_addr_t;

  logic                                    open_valid_q;
  beat_addr_t                              open_beat_q;
  axi_data_t                               open_data_q;
  axi_strb_t                               open_strb_q;

  logic         [           BeatShift-1:0] offset;
  beat_addr_t                              in_beat;
  logic         [             InBytes-1:0] in_mask;
  logic         [       8*WindowBytes-1:0] window_data;
  logic         [         WindowBytes-1:0] window_strb;
  axi_data_t                               low_data;
  axi_strb_t                               low_strb;
  axi_data_t                               high_data;
  axi_strb_t                               high_strb;
  axi_data_t                               merged_data;
  axi_strb_t                               merged_strb;
  logic                                    take;
  logic                                    complete;
  logic                                    drain_now;
  logic                                    push_valid;
  logic                                    push_ready;
  irz_wr_beat_t                            push_beat;
  logic         [$clog2(QueueDepth+1)-1:0] queue_count;

  // place the bytes in a window of two beats
  assign offset  = in_addr_i[BeatShift-1:0];
  assign in_beat = in_addr_i[AxiAddrW-1:BeatShift];

  always_comb begin
    for (int unsigned b = 0; b < InBytes; b++) begin
      in_mask[b] = (b < 32'(in_bytes_i));
    end
  end

  assign window_data = (8 * WindowBytes)'(in_data_i) << {offset, 3'd0};
  assign window_strb = WindowBytes'(in_mask) << offset;
  assign low_data = window_data[AxiDataW-1:0];
  assign low_strb = window_strb[AxiStrbW-1:0];
  assign high_data = AxiDataW'(window_data[8*WindowBytes-1:AxiDataW]);
  assign high_strb = AxiStrbW'(window_strb[WindowBytes-1:AxiStrbW]);

  always_comb begin
    for (int unsigned b = 0; b < BeatBytes; b++) begin
      merged_data[8*b+:8] = low_strb[b] ? low_data[8*b+:8] : open_data_q[8*b+:8];
    end
  end
  assign merged_strb = (open_valid_q ? open_strb_q : '0) | low_strb;

  // a beat is complete once its last byte is written, because entries arrive in address order
  assign in_ready_o = push_ready;
  assign take = in_valid_i && in_ready_o;
  assign complete = low_strb[BeatBytes-1];
  assign drain_now = drain_i && !in_valid_i && open_valid_q;
  assign push_valid = (take && complete) || drain_now;

  always_comb begin
    push_beat = '0;
    push_beat.addr = {(take ? in_beat : open_beat_q), BeatShift'(0)};
    push_beat.len = '0;
    push_beat.region = region_i;
    push_beat.data = take ? merged_data : open_data_q;
    push_beat.strb = take ? merged_strb : open_strb_q;
    push_beat.last = 1'b1;
  end

  // open beat
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      open_valid_q <= 1'b0;
      open_strb_q  <= '0;
    end else if (clear_i) begin
      open_valid_q <= 1'b0;
      open_strb_q  <= '0;
    end else if (take) begin
      if (complete) begin
        open_valid_q <= (high_strb != '0);
        open_strb_q  <= high_strb;
      end else begin
        open_valid_q <= 1'b1;
        open_strb_q  <= merged_strb;
      end
    end else if (drain_now && push_ready) begin
      open_valid_q <= 1'b0;
      open_strb_q  <= '0;
    end
  end

  always_ff @(posedge clk_i) begin
    if (take) begin
      open_beat_q <= complete ? in_beat + 1'b1 : in_beat;
      open_data_q <= complete ? high_data : merged_data;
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

  assign drained_o = !open_valid_q && (queue_count == '0);

`ifndef SYNTHESIS
  in_size_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      in_valid_i |-> (in_bytes_i != '0) && (32'(in_bytes_i) <= InBytes));
  in_continues_open_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni || clear_i)
      in_valid_i && open_valid_q |-> in_beat == open_beat_q);
  in_after_open_bytes_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni || clear_i)
      in_valid_i && open_valid_q |-> (open_strb_q & low_strb) == '0);
  open_has_bytes_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) open_valid_q |-> open_strb_q != '0);
  region_fixed_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $stable(region_i));
  beat_hold_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni || clear_i)
      beat_valid_o && !beat_ready_i |=> beat_valid_o && $stable(
      beat_o
  ));
`endif

endmodule
