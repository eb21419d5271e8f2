// the unit has no sized structure, and it takes Cfg like every unit
/* verilator lint_off UNUSEDPARAM */
module irz_vec_unit #(
    parameter irz_pkg::irz_cfg_t Cfg = irz_pkg::IrzDefaultCfg
) (
    /* verilator lint_on UNUSEDPARAM */
    input  logic                         clk_i,
    input  logic                         rst_ni,
    input  logic                         cmd_start_i,
    input  irz_pkg::irz_cmd_t            cmd_i,
    input  logic                         kill_i,
    output logic                         idle_o,
    output logic                         flag_invalid_o,
    output logic                         flag_overflow_o,
    // RdVecX, RdVecY
    output logic                  [ 1:0] rd_req_valid_o,
    input  logic                  [ 1:0] rd_req_ready_i,
    output irz_pkg::irz_rd_req_t         rd_req_o       [2],
    input  logic                  [ 1:0] rd_rsp_valid_i,
    output logic                  [ 1:0] rd_rsp_ready_o,
    input  irz_pkg::irz_rd_rsp_t         rd_rsp_i       [2],
    // WrVec
    output logic                         wr_valid_o,
    input  logic                         wr_ready_i,
    output irz_pkg::irz_wr_beat_t        wr_o,
    output logic                  [63:0] result_o
);

  import irz_pkg::*;

  // a vector of 2^31 FP64 elements is 2^28 beats
  localparam int unsigned BeatCountW = DimW - 3;
  localparam int unsigned BeatShift = $clog2(BeatBytes);
  localparam int unsigned GranuleShift = $clog2(GranuleBytes);
  localparam int unsigned BurstW = GranuleShift - BeatShift + 1;
  localparam int unsigned ByteCountW = DimW + 3;
  localparam int unsigned OutDepth = 64;
  localparam int unsigned OccW = $clog2(OutDepth + 1);
  localparam int unsigned LaneCount = BeatBytes / 4;
  localparam int unsigned ChanX = 0;
  localparam int unsigned ChanY = 1;

  logic     rst_n;
  logic     cmd_start;
  // only the opcode, type, length, addresses and alpha are used
  /* verilator lint_off UNUSEDSIGNAL */
  irz_cmd_t cmd;
  /* verilator lint_on UNUSEDSIGNAL */
  logic     kill;

  // reset stage
  irz_rst_stage u_rst_stage (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .rst_no(rst_n)
  );

  // command boundary
  irz_cmd_reg u_cmd_reg (
      .clk_i      (clk_i),
      .rst_ni     (rst_n),
      .cmd_start_i(cmd_start_i),
      .cmd_i      (cmd_i),
      .kill_i     (kill_i),
      .cmd_start_o(cmd_start),
      .cmd_o      (cmd),
      .kill_o     (kill)
  );

  typedef enum logic [1:0] {
    ModeIdle = 2'd0,
    ModeDot  = 2'd1,
    ModeAxpy = 2'd2
  } vec_mode_e;

  vec_mode_e                         mode_q;
  irz_dtype_e                        dtype_q;
  logic       [                63:0] alpha_q;
  logic       [        AxiAddrW-1:3] out_addr_q;
  logic       [      BeatCountW-1:0] y_left_q;
  logic       [                 1:0] sub_q;
  logic       [                 1:0] sub_last_q;
  logic       [       LaneCount-1:0] tail_lanes_q;
  axi_strb_t                         tail_strb_q;
  logic       [AxiAddrW-1:BeatShift] wr_addr_q;
  logic       [      BeatCountW-1:0] wr_left_q;
  logic       [          BurstW-1:0] wr_burst_left_q;
  logic       [            OccW-1:0] occupancy_q;
  logic                              dot_write_q;

  logic                              start;
  logic                              dot_start;
  logic                              axpy_start;
  irz_dtype_e                        start_dtype;
  logic       [                 2:0] in_shift;
  logic       [                 2:0] out_shift;
  logic       [      ByteCountW-1:0] x_bytes;
  logic       [      ByteCountW-1:0] y_bytes;
  logic       [      BeatCountW-1:0] x_beats;
  logic       [      BeatCountW-1:0] y_beats;
  logic       [                 5:0] tail_bytes;
  logic       [       LaneCount-1:0] tail_lanes;
  logic                              fp64_start;

  assign start = cmd_start && !kill;
  assign start_dtype = irz_dtype_e'(cmd.desc.dtype);
  assign dot_start = start && (cmd.desc.opcode == OpDot);
  assign axpy_start = start && (cmd.desc.opcode == OpAxpy);
  assign fp64_start = (start_dtype == TypeFp64);

  // stream lengths in beats
  always_comb begin
    in_shift = elem_shift_in(start_dtype);
    out_shift = elem_shift_out(start_dtype);
    x_bytes = ByteCountW'(cmd.desc.m) << in_shift;
    y_bytes = ByteCountW'(cmd.desc.m) << out_shift;
    x_beats = BeatCountW'((x_bytes + ByteCountW'(BeatBytes - 1)) >> BeatShift);
    y_beats = BeatCountW'((y_bytes + ByteCountW'(BeatBytes - 1)) >> BeatShift);
    tail_bytes = y_bytes[BeatShift-1:0];
    tail_lanes = '1;
    if (fp64_start && (cmd.desc.m[2:0] != '0)) begin
      tail_lanes = LaneCount'((LaneCount'(1) << cmd.desc.m[2:0]) - 1'b1);
    end else if (!fp64_start && (cmd.desc.m[3:0] != '0)) begin
      tail_lanes = (LaneCount'(1) << cmd.desc.m[3:0]) - 1'b1;
    end
  end

  // command setup
  always_ff @(posedge clk_i or negedge rst_n) begin
    if (!rst_n) begin
      dtype_q <= TypeFp64;
      sub_last_q <= '0;
    end else if (start) begin
      dtype_q <= start_dtype;
      case (start_dtype)
        TypeBf16: sub_last_q <= 2'd1;
        TypeInt8: sub_last_q <= 2'd3;
        default:  sub_last_q <= 2'd0;
      endcase
    end
  end

  logic [63:0] alpha_word;
  axi_addr_t out_base;

  assign alpha_word = desc_alpha(cmd.desc);
  assign out_base   = desc_out(cmd.desc);

  always_ff @(posedge clk_i) begin
    if (start) begin
      alpha_q <= fp64_start ? alpha_word : {32'd0, alpha_word[31:0]};
      out_addr_q <= out_base[AxiAddrW-1:3];
      tail_lanes_q <= tail_lanes;
      tail_strb_q <= (tail_bytes == '0) ? '1 : (axi_strb_t'(1) << tail_bytes) - 1'b1;
    end
  end

  // read streams
  logic x_busy;
  logic y_busy;

  irz_vec_fetch #(
      .BeatCountW(BeatCountW)
  ) u_fetch_x (
      .clk_i      (clk_i),
      .rst_ni     (rst_n),
      .clear_i    (kill),
      .load_i     (dot_start || axpy_start),
      .base_i     (desc_x(cmd.desc)),
      .beats_i    (x_beats),
      .busy_o     (x_busy),
      .req_valid_o(rd_req_valid_o[ChanX]),
      .req_ready_i(rd_req_ready_i[ChanX]),
      .req_o      (rd_req_o[ChanX])
  );

  irz_vec_fetch #(
      .BeatCountW(BeatCountW)
  ) u_fetch_y (
      .clk_i      (clk_i),
      .rst_ni     (rst_n),
      .clear_i    (kill),
      .load_i     (dot_start || axpy_start),
      .base_i     (axpy_start ? out_base : desc_dot_y(cmd.desc)),
      .beats_i    (axpy_start ? y_beats : x_beats),
      .busy_o     (y_busy),
      .req_valid_o(rd_req_valid_o[ChanY]),
      .req_ready_i(rd_req_ready_i[ChanY]),
      .req_o      (rd_req_o[ChanY])
  );

  // A beat that carries an error is held until the kill that the read engine's error brings, so no
  // result computed from it is written.
  logic both_valid;
  logic axpy_fire;
  logic x_pop;
  logic credit;
  logic dot_take;

  assign both_valid = rd_rsp_valid_i[ChanX] && rd_rsp_valid_i[ChanY] &&
      !rd_rsp_i[ChanX].err && !rd_rsp_i[ChanY].err;
  assign credit = (occupancy_q < OccW'(OutDepth));
  assign axpy_fire = !kill && (mode_q == ModeAxpy) && (y_left_q != '0) && both_valid && credit;
  assign x_pop = (sub_q == sub_last_q) || (y_left_q == BeatCountW'(1));

  assign rd_rsp_ready_o[ChanX] = kill || (axpy_fire && x_pop) || dot_take;
  assign rd_rsp_ready_o[ChanY] = kill || axpy_fire || dot_take;

  always_ff @(posedge clk_i or negedge rst_n) begin
    if (!rst_n) begin
      y_left_q <= '0;
      sub_q <= '0;
    end else if (kill) begin
      y_left_q <= '0;
      sub_q <= '0;
    end else if (axpy_start) begin
      y_left_q <= y_beats;
      sub_q <= '0;
    end else if (axpy_fire) begin
      y_left_q <= y_left_q - 1'b1;
      sub_q <= x_pop ? '0 : sub_q + 1'b1;
    end
  end

  // dot feed
  logic        step_valid;
  logic [63:0] step_a;
  logic [63:0] step_b;
  logic [31:0] dot_int_sum;
  logic        dot_issued;
  logic        dot_busy;

  irz_vec_dot u_dot (
      .clk_i       (clk_i),
      .rst_ni      (rst_n),
      .clear_i     (kill),
      .load_i      (dot_start),
      .dtype_i     (dtype_q),
      .count_i     (cmd.desc.m),
      .beat_valid_i(!kill && (mode_q == ModeDot) && both_valid),
      .beat_ready_o(dot_take),
      .x_i         (rd_rsp_i[ChanX].data),
      .y_i         (rd_rsp_i[ChanY].data),
      .step_valid_o(step_valid),
      .step_a_o    (step_a),
      .step_b_o    (step_b),
      .int_sum_o   (dot_int_sum),
      .issued_o    (dot_issued),
      .busy_o      (dot_busy)
  );

  // lanes
  logic                      lanes_out_valid;
  axi_data_t                 lanes_out_data;
  logic      [         63:0] dot_sum;
  logic                      lanes_busy;
  logic                      lanes_invalid;
  logic                      lanes_overflow;
  logic      [LaneCount-1:0] lane_mask;

  assign lane_mask = (y_left_q == BeatCountW'(1)) ? tail_lanes_q : '1;

  irz_vec_lanes u_lanes (
      .clk_i       (clk_i),
      .rst_ni      (rst_n),
      .dtype_i     (dtype_q),
      .dot_mode_i  (mode_q == ModeDot),
      .dot_clear_i (dot_start),
      .alpha_i     (alpha_q),
      .beat_valid_i(axpy_fire),
      .lane_mask_i (lane_mask),
      .x_i         (rd_rsp_i[ChanX].data),
      .sub_i       (sub_q),
      .y_i         (rd_rsp_i[ChanY].data),
      .out_valid_o (lanes_out_valid),
      .out_data_o  (lanes_out_data),
      .step_valid_i(step_valid),
      .step_a_i    (step_a),
      .step_b_i    (step_b),
      .dot_sum_o   (dot_sum),
      .busy_o      (lanes_busy),
      .invalid_o   (lanes_invalid),
      .overflow_o  (lanes_overflow)
  );

  // axpy results wait here for the write engine
  logic                 out_push;
  logic                 out_in_ready;
  logic                 out_valid;
  logic                 out_pop;
  axi_data_t            out_data;
  /* verilator lint_off UNUSEDSIGNAL */
  logic      [OccW-1:0] out_count;
  /* verilator lint_on UNUSEDSIGNAL */

  assign out_push = lanes_out_valid && !kill;

  irz_fifo_ram #(
      .T    (axi_data_t),
      .Depth(OutDepth)
  ) u_out (
      .clk_i      (clk_i),
      .rst_ni     (rst_n),
      .flush_i    (kill),
      .in_valid_i (out_push),
      .in_ready_o (out_in_ready),
      .in_data_i  (lanes_out_data),
      .out_valid_o(out_valid),
      .out_ready_i(out_pop),
      .out_data_o (out_data),
      .count_o    (out_count)
  );

  always_ff @(posedge clk_i or negedge rst_n) begin
    if (!rst_n) begin
      occupancy_q <= '0;
    end else if (kill) begin
      occupancy_q <= '0;
    end else begin
      occupancy_q <= occupancy_q + OccW'(axpy_fire) - OccW'(out_pop);
    end
  end

  // axpy write bursts follow the same granule cuts as the y reads
  logic         [BurstW-1:0] wr_room;
  logic                      wr_short_tail;
  logic         [BurstW-1:0] wr_burst;
  logic                      wr_first;
  irz_wr_beat_t              axpy_beat;
  irz_wr_beat_t              dot_beat;
  logic                      wr_fire;

  assign wr_room = BurstW'(MaxBurstBeats) - BurstW'(wr_addr_q[GranuleShift-1:BeatShift]);
  assign wr_short_tail = (wr_left_q[BeatCountW-1:BurstW] == '0) &&
      (wr_left_q[BurstW-1:0] < wr_room);
  assign wr_burst = wr_short_tail ? wr_left_q[BurstW-1:0] : wr_room;
  assign wr_first = (wr_burst_left_q == '0);

  always_comb begin
    axpy_beat = '0;
    axpy_beat.addr = {wr_addr_q, BeatShift'(0)};
    axpy_beat.len = 2'(wr_burst - 1'b1);
    axpy_beat.region = RegionOut0;
    axpy_beat.data = out_data;
    axpy_beat.strb = (wr_left_q == BeatCountW'(1)) ? tail_strb_q : '1;
    axpy_beat.last = wr_first ? (wr_burst == BurstW'(1)) : (wr_burst_left_q == BurstW'(1));
  end

  // dot result, 8 bytes at an 8-byte aligned address
  logic [63:0] dot_result;

  assign dot_result = (dtype_q == TypeFp64) ? dot_sum :
      {32'd0, ((dtype_q == TypeInt8) ? dot_int_sum : dot_sum[31:0])};

  always_comb begin
    dot_beat = '0;
    dot_beat.addr = {out_addr_q[AxiAddrW-1:BeatShift], BeatShift'(0)};
    dot_beat.len = '0;
    dot_beat.region = RegionOut0;
    dot_beat.data = axi_data_t'(dot_result) << {out_addr_q[BeatShift-1:3], 6'd0};
    dot_beat.strb = axi_strb_t'(8'hFF) << {out_addr_q[BeatShift-1:3], 3'd0};
    dot_beat.last = 1'b1;
  end

  assign wr_valid_o = !kill && ((mode_q == ModeAxpy) ? out_valid : dot_write_q);
  assign wr_o = (mode_q == ModeAxpy) ? axpy_beat : dot_beat;
  assign wr_fire = wr_valid_o && wr_ready_i;
  assign out_pop = wr_fire && (mode_q == ModeAxpy);

  always_ff @(posedge clk_i or negedge rst_n) begin
    if (!rst_n) begin
      wr_left_q <= '0;
      wr_burst_left_q <= '0;
    end else if (kill) begin
      wr_left_q <= '0;
      wr_burst_left_q <= '0;
    end else if (axpy_start) begin
      wr_left_q <= y_beats;
      wr_burst_left_q <= '0;
    end else if (out_pop) begin
      wr_left_q <= wr_left_q - 1'b1;
      wr_burst_left_q <= wr_first ? wr_burst - 1'b1 : wr_burst_left_q - 1'b1;
    end
  end

  always_ff @(posedge clk_i) begin
    if (axpy_start) begin
      wr_addr_q <= out_base[AxiAddrW-1:BeatShift];
    end else if (out_pop) begin
      wr_addr_q <= wr_addr_q + 1'b1;
    end
  end

  // command state
  logic dot_finish;

  assign dot_finish = (mode_q == ModeDot) && !dot_write_q && dot_issued && !dot_busy && !lanes_busy;

  always_ff @(posedge clk_i or negedge rst_n) begin
    if (!rst_n) begin
      mode_q <= ModeIdle;
      dot_write_q <= 1'b0;
      result_o <= '0;
    end else if (kill) begin
      mode_q <= ModeIdle;
      dot_write_q <= 1'b0;
    end else if (start) begin
      mode_q <= dot_start ? ModeDot : (axpy_start ? ModeAxpy : ModeIdle);
      dot_write_q <= 1'b0;
      result_o <= '0;
    end else begin
      if (dot_finish) begin
        dot_write_q <= 1'b1;
        result_o <= dot_result;
      end
      if ((mode_q == ModeDot) && wr_fire) begin
        mode_q <= ModeIdle;
        dot_write_q <= 1'b0;
      end
      if (out_pop && (wr_left_q == BeatCountW'(1))) begin
        mode_q <= ModeIdle;
      end
    end
  end

  // sticky flags
  always_ff @(posedge clk_i or negedge rst_n) begin
    if (!rst_n) begin
      flag_invalid_o  <= 1'b0;
      flag_overflow_o <= 1'b0;
    end else if (start) begin
      flag_invalid_o  <= 1'b0;
      flag_overflow_o <= 1'b0;
    end else begin
      if (lanes_invalid) begin
        flag_invalid_o <= 1'b1;
      end
      if (lanes_overflow) begin
        flag_overflow_o <= 1'b1;
      end
    end
  end

  assign idle_o = (mode_q == ModeIdle) && !lanes_busy && !dot_busy && !x_busy && !y_busy &&
      (occupancy_q == '0);

`ifndef SYNTHESIS
  property p_out_room;
    @(posedge clk_i) disable iff (!rst_n) out_push |-> out_in_ready;
  endproperty
  assert property (p_out_room);

  property p_wr_hold;
    @(posedge clk_i) disable iff (!rst_n)
    wr_valid_o && !wr_ready_i |=> kill || (wr_valid_o && $stable(
        wr_o
    ));
  endproperty
  assert property (p_wr_hold);

  property p_occupancy_bound;
    @(posedge clk_i) disable iff (!rst_n) occupancy_q <= OccW'(OutDepth);
  endproperty
  assert property (p_occupancy_bound);

  property p_occupancy_covers_queue;
    @(posedge clk_i) disable iff (!rst_n || kill) out_count <= occupancy_q;
  endproperty
  assert property (p_occupancy_covers_queue);

  property p_start_when_idle;
    @(posedge clk_i) disable iff (!rst_n) start && (dot_start || axpy_start) |-> idle_o;
  endproperty
  assert property (p_start_when_idle);

  property p_busy_after_start;
    @(posedge clk_i) disable iff (!rst_n) dot_start || axpy_start |=> !idle_o;
  endproperty
  assert property (p_busy_after_start);

  property p_last_beat_closes_burst;
    @(posedge clk_i) disable iff (!rst_n || kill)
    out_pop && (wr_left_q == BeatCountW'(1)) |-> axpy_beat.last;
  endproperty
  assert property (p_last_beat_closes_burst);

  property p_results_in_axpy;
    @(posedge clk_i) disable iff (!rst_n || kill) lanes_out_valid |-> mode_q == ModeAxpy;
  endproperty
  assert property (p_results_in_axpy);

  property p_no_stray_response;
    @(posedge clk_i) disable iff (!rst_n || kill) (|rd_rsp_valid_i) |-> mode_q != ModeIdle;
  endproperty
  assert property (p_no_stray_response);
`endif

endmodule
