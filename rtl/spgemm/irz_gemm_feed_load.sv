module irz_gemm_feed_load #(
    parameter irz_pkg::irz_cfg_t Cfg = irz_pkg::IrzDefaultCfg,
    localparam int unsigned BeatIdxW = irz_gemm_feed_pkg::BeatIdxW,
    localparam int unsigned HalfBeats = Cfg.AwinBytes / 2 / irz_pkg::BeatBytes,
    localparam int unsigned SlotW = $clog2(HalfBeats),
    localparam int unsigned BaseBeatW = irz_pkg::AxiAddrW - 6
) (
    input  logic                                                           clk_i,
    input  logic                                                           rst_ni,
    input  logic                                                           flush_i,
    input  logic                     [                  2:0]               elem_shift_i,
    input  logic                     [        BaseBeatW-1:0]               base_beat_i,
    input  logic                                                           aload_valid_i,
    output logic                                                           aload_ready_o,
    input  irz_pkg::irz_gemm_aload_t                                       aload_i,
    output logic                                                           rd_req_valid_o,
    input  logic                                                           rd_req_ready_i,
    output irz_pkg::irz_rd_req_t                                           rd_req_o,
    input  logic                                                           rd_rsp_valid_i,
    output logic                                                           rd_rsp_ready_o,
    // beats return whole bursts in order, and read errors are reported by the read engine
    // verilator lint_off UNUSEDSIGNAL
    input  irz_pkg::irz_rd_rsp_t                                           rd_rsp_i,
    // verilator lint_on UNUSEDSIGNAL
    output logic                     [                  1:0]               armed_o,
    output logic                     [                  1:0][BeatIdxW-1:0] written_o,
    input  logic                                                           release_valid_i,
    input  logic                                                           release_half_i,
    input  logic                                                           free_valid_i,
    input  logic                                                           free_half_i,
    input  logic                     [         BeatIdxW-1:0]               free_beat_i,
    output logic                                                           wr_valid_o,
    input  logic                                                           wr_ready_i,
    output logic                                                           wr_half_o,
    output logic                     [            SlotW-1:0]               wr_slot_o,
    output logic                     [irz_pkg::AxiDataW-1:0]               wr_data_o,
    output logic                                                           idle_o
);

  import irz_pkg::*;
  import irz_gemm_feed_pkg::*;

  localparam int unsigned NumHalves = 2;
  localparam int unsigned TagDepth = 64;
  localparam int unsigned LenW = 2;
  localparam int unsigned BurstW = 3;
  localparam int unsigned ByteW = $clog2(BeatBytes);
  typedef struct packed {
    logic                half;
    logic [AxiDataW-1:0] data;
  } beat_t;

  localparam logic [BeatIdxW:0] AheadLimit = (BeatIdxW + 1)'(HalfBeats - MaxBurstBeats);

  // aload input
  /* verilator lint_off UNUSEDSIGNAL */
  logic [1:0] in_count;
  /* verilator lint_on UNUSEDSIGNAL */
  logic in_valid;
  logic in_ready;
  irz_gemm_aload_t in_aload;

  logic aload_room;

  assign aload_ready_o = aload_room && !flush_i;

  irz_fifo #(
      .T    (irz_gemm_aload_t),
      .Depth(2)
  ) u_aload_fifo (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (flush_i),
      .in_valid_i (aload_valid_i && aload_ready_o),
      .in_ready_o (aload_room),
      .in_data_i  (aload_i),
      .out_valid_o(in_valid),
      .out_ready_i(in_ready),
      .out_data_o (in_aload),
      .count_o    (in_count)
  );

  // window beat range, two steps
  logic prep_valid_q;
  logic prep_half_q;
  logic prep_fifo_q;
  logic [BeatIdxW-1:0] prep_first_q;
  logic [PosEndW-1:0] prep_end_q;
  logic ready_valid_q;
  logic ready_half_q;
  logic ready_fifo_q;
  logic [BeatIdxW-1:0] ready_first_q;
  logic [BeatIdxW-1:0] ready_end_q;
  logic [BaseBeatW-1:0] ready_abs_q;
  logic [ByteW-1:0] ready_end_byte_q;
  logic arm;

  assign in_ready = !prep_valid_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      prep_valid_q  <= 1'b0;
      ready_valid_q <= 1'b0;
    end else if (flush_i) begin
      prep_valid_q  <= 1'b0;
      ready_valid_q <= 1'b0;
    end else begin
      if (in_valid && in_ready) begin
        prep_valid_q <= 1'b1;
      end else if (prep_valid_q && !ready_valid_q) begin
        prep_valid_q <= 1'b0;
      end
      if (prep_valid_q && !ready_valid_q) begin
        ready_valid_q <= 1'b1;
      end else if (arm) begin
        ready_valid_q <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (in_valid && in_ready) begin
      prep_half_q  <= in_aload.half;
      prep_fifo_q  <= in_aload.fifo;
      prep_first_q <= beat_floor(PosEndW'(in_aload.first), elem_shift_i);
      prep_end_q   <= PosEndW'(in_aload.first) + PosEndW'(in_aload.count);
    end
    if (prep_valid_q && !ready_valid_q) begin
      ready_half_q <= prep_half_q;
      ready_fifo_q <= prep_fifo_q;
      ready_first_q <= prep_first_q;
      ready_end_q <= beat_ceil(prep_end_q, elem_shift_i);
      ready_abs_q <= base_beat_i + BaseBeatW'(prep_first_q);
      ready_end_byte_q <= ByteW'(prep_end_q << (elem_shift_i + 3'd4));
    end
  end

  // half state
  logic [NumHalves-1:0] armed_q;
  logic [NumHalves-1:0][BeatIdxW-1:0] written_q;
  logic [NumHalves-1:0][BeatIdxW-1:0] end_q;
  logic [NumHalves-1:0][BeatIdxW-1:0] free_q;
  logic [NumHalves-1:0][BeatIdxW-1:0] first_q;
  logic [NumHalves-1:0][BeatIdxW-1:0] wrap_q;
  logic [NumHalves-1:0][ByteW-1:0] end_byte_q;
  logic [NumHalves-1:0] wraps_q;
  logic [NumHalves-1:0] drained;
  logic wr_fire;

  for (genvar h = 0; h < NumHalves; h++) begin : g_drained
    assign drained[h] = (written_q[h] == end_q[h]);
  end

  // request generator
  logic busy_q;
  logic gen_half_q;
  logic [BeatIdxW-1:0] gen_beat_q;
  logic [BeatIdxW-1:0] gen_left_q;
  logic [BaseBeatW-1:0] gen_abs_q;
  logic gen_fifo_q;
  logic [BurstW-1:0] to_granule;
  logic [BurstW-1:0] burst;
  logic [BeatIdxW:0] ahead;
  logic fits;
  logic tag_ready;
  logic req_fire;
  logic stop;
  logic [BeatIdxW-1:0] stop_end;

  assign arm = ready_valid_q && !busy_q && !armed_q[ready_half_q] && drained[ready_half_q];

  assign to_granule = BurstW'(MaxBurstBeats) - BurstW'(gen_abs_q[1:0]);
  assign burst = (gen_left_q < BeatIdxW'(to_granule)) ? BurstW'(gen_left_q) : to_granule;

  // a fifo window may run HalfBeats beats past the oldest one a member still needs. The check
  // leaves room for a whole burst, so it does not wait on the burst length.
  assign ahead = {1'b0, gen_beat_q} - {1'b0, free_q[gen_half_q]};
  assign fits = !gen_fifo_q || ahead[BeatIdxW] || (ahead <= AheadLimit);

  assign rd_req_valid_o = busy_q && fits && tag_ready && !flush_i;
  assign rd_req_o.addr = {gen_abs_q, 6'b0};
  assign rd_req_o.len = LenW'(burst - BurstW'(1));
  assign req_fire = rd_req_valid_o && rd_req_ready_i;

  // once the members of the window are done, the rest of its beats is not requested
  assign stop = busy_q && !armed_q[gen_half_q] && (!rd_req_valid_o || req_fire);
  assign stop_end = gen_beat_q + (req_fire ? BeatIdxW'(burst) : '0);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      busy_q <= 1'b0;
    end else if (flush_i) begin
      busy_q <= 1'b0;
    end else if (arm) begin
      busy_q <= (ready_end_q != ready_first_q);
    end else if (stop) begin
      busy_q <= 1'b0;
    end else if (req_fire) begin
      busy_q <= (gen_left_q != BeatIdxW'(burst));
    end
  end

  always_ff @(posedge clk_i) begin
    if (arm) begin
      gen_half_q <= ready_half_q;
      gen_fifo_q <= ready_fifo_q;
      gen_beat_q <= ready_first_q;
      gen_left_q <= ready_end_q - ready_first_q;
      gen_abs_q  <= ready_abs_q;
    end else if (req_fire) begin
      gen_beat_q <= gen_beat_q + BeatIdxW'(burst);
      gen_left_q <= gen_left_q - BeatIdxW'(burst);
      gen_abs_q  <= gen_abs_q + BaseBeatW'(burst);
    end
  end

  // bursts in flight, in request order
  /* verilator lint_off UNUSEDSIGNAL */
  logic [$clog2(TagDepth+1)-1:0] tag_count;
  /* verilator lint_on UNUSEDSIGNAL */
  logic tag_valid;
  logic tag_half;
  logic rsp_fire;

  irz_fifo #(
      .T    (logic),
      .Depth(TagDepth)
  ) u_tag_fifo (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (flush_i),
      .in_valid_i (req_fire),
      .in_ready_o (tag_ready),
      .in_data_i  (gen_half_q),
      .out_valid_o(tag_valid),
      .out_ready_i(rsp_fire && rd_rsp_i.last),
      .out_data_o (tag_half),
      .count_o    (tag_count)
  );

  // beat writer, two entries so that the response ready does not wait on the buffer port
  /* verilator lint_off UNUSEDSIGNAL */
  logic [1:0] beat_count;
  /* verilator lint_on UNUSEDSIGNAL */
  beat_t beat_in;
  beat_t beat_head;
  logic beat_room;
  logic write_valid;
  logic write_half;
  logic [AxiDataW-1:0] write_data;

  assign beat_in.half = tag_half;
  assign beat_in.data = rd_rsp_i.data;
  assign rd_rsp_ready_o = tag_valid && beat_room && !flush_i;
  assign rsp_fire = rd_rsp_valid_i && rd_rsp_ready_o;
  assign wr_fire = write_valid && wr_ready_i;

  irz_fifo #(
      .T    (beat_t),
      .Depth(2)
  ) u_beat_fifo (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (flush_i),
      .in_valid_i (rsp_fire),
      .in_ready_o (beat_room),
      .in_data_i  (beat_in),
      .out_valid_o(write_valid),
      .out_ready_i(wr_fire),
      .out_data_o (beat_head),
      .count_o    (beat_count)
  );

  assign write_half = beat_head.half;
  assign write_data = beat_head.data;

  // a window of blocks smaller than a beat can need HalfBeats + 1 beats when its first block is
  // not beat aligned. Its last beat then shares the ring slot of its first beat, so the lanes
  // below the window end come from the new beat and the others from a saved copy of the first.
  logic [AxiDataW-1:0] first_copy_q;
  logic wrapping;

  always_ff @(posedge clk_i) begin
    if (wr_fire && (written_q[write_half] == first_q[write_half])) begin
      first_copy_q <= write_data;
    end
  end

  assign wrapping = wraps_q[write_half] && (written_q[write_half] == wrap_q[write_half]);

  always_comb begin
    wr_data_o = write_data;
    if (wrapping) begin
      for (int unsigned i = 0; i < BeatBytes; i++) begin
        if (ByteW'(i) >= end_byte_q[write_half]) begin
          wr_data_o[i*8+:8] = first_copy_q[i*8+:8];
        end
      end
    end
  end

  assign wr_valid_o = write_valid;
  assign wr_half_o  = write_half;
  assign wr_slot_o  = written_q[write_half][SlotW-1:0];

  // arm, fill, free and release of each half
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      armed_q    <= '0;
      written_q  <= '0;
      end_q      <= '0;
      free_q     <= '0;
      first_q    <= '0;
      wrap_q     <= '0;
      end_byte_q <= '0;
      wraps_q    <= '0;
    end else if (flush_i) begin
      armed_q    <= '0;
      written_q  <= '0;
      end_q      <= '0;
      free_q     <= '0;
      first_q    <= '0;
      wrap_q     <= '0;
      end_byte_q <= '0;
      wraps_q    <= '0;
    end else begin
      for (int unsigned h = 0; h < NumHalves; h++) begin
        if (arm && (ready_half_q == 1'(h))) begin
          armed_q[h] <= 1'b1;
          written_q[h] <= ready_first_q;
          end_q[h] <= ready_end_q;
          free_q[h] <= ready_first_q;
          first_q[h] <= ready_first_q;
          wrap_q[h] <= ready_first_q + BeatIdxW'(HalfBeats);
          end_byte_q[h] <= ready_end_byte_q;
          wraps_q[h] <= !ready_fifo_q && (ready_end_q - ready_first_q == BeatIdxW'(HalfBeats + 1));
        end else begin
          if (release_valid_i && (release_half_i == 1'(h))) begin
            armed_q[h] <= 1'b0;
          end
          if (stop && (gen_half_q == 1'(h))) begin
            end_q[h] <= stop_end;
          end
          if (wr_fire && (write_half == 1'(h))) begin
            written_q[h] <= written_q[h] + BeatIdxW'(1);
          end
          if (free_valid_i && (free_half_i == 1'(h))) begin
            free_q[h] <= free_beat_i;
          end
        end
      end
    end
  end

  assign armed_o = armed_q;
  assign written_o = written_q;

  assign idle_o = !in_valid && !prep_valid_q && !ready_valid_q && !busy_q && !tag_valid &&
      !write_valid && (armed_q == '0);

`ifndef SYNTHESIS
  logic [ByteW-1:0] prep_first_byte_q;
  logic [ByteW-1:0] first_byte_q;

  always_ff @(posedge clk_i) begin
    if (in_valid && in_ready) begin
      prep_first_byte_q <= ByteW'(PosEndW'(in_aload.first) << (elem_shift_i + 3'd4));
    end
    if (prep_valid_q && !ready_valid_q) begin
      first_byte_q <= prep_first_byte_q;
    end
  end

  logic req_waiting_q;
  irz_rd_req_t req_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      req_waiting_q <= 1'b0;
    end else begin
      req_waiting_q <= rd_req_valid_o && !rd_req_ready_i && !flush_i;
    end
  end

  always_ff @(posedge clk_i) begin
    req_q <= rd_req_o;
  end

  req_hold_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni || flush_i)
      req_waiting_q |-> rd_req_valid_o && rd_req_o == req_q);
  req_in_granule_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      rd_req_valid_o |-> 3'(rd_req_o.addr[7:6]) + 3'(rd_req_o.len) <= 3'd3);
  window_fits_half_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni || flush_i)
      arm && !ready_fifo_q |-> ready_end_q - ready_first_q <= BeatIdxW'(HalfBeats) ||
      ready_end_q - ready_first_q == BeatIdxW'(HalfBeats + 1) &&
      ready_end_byte_q <= first_byte_q);
  write_within_window_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni || flush_i)
      wr_fire |-> written_q[write_half] != end_q[write_half]);
  release_armed_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni || flush_i)
      release_valid_i |-> armed_q[release_half_i]);
  rsp_with_tag_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni || flush_i) rd_rsp_valid_i |-> tag_valid);
  free_only_forward_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni || flush_i) free_valid_i |-> $signed(
      free_beat_i - free_q[free_half_i]
  ) >= 0);
`endif

endmodule
