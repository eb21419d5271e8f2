module irz_gemm_feed_member #(
    parameter irz_pkg::irz_cfg_t Cfg = irz_pkg::IrzDefaultCfg,
    localparam int unsigned BeatIdxW = irz_gemm_feed_pkg::BeatIdxW,
    localparam int unsigned HalfBeats = Cfg.AwinBytes / 2 / irz_pkg::BeatBytes,
    localparam int unsigned SlotW = $clog2(HalfBeats),
    localparam int unsigned RowW = SlotW - 1
) (
    input  logic                                                                   clk_i,
    input  logic                                                                   rst_ni,
    input  logic                                                                   flush_i,
    input  logic                                                                   symbolic_i,
    input  logic                     [                 2:0]                        elem_shift_i,
    input  logic                     [irz_pkg::BlkDimW-1:0]                        m_rows_i,
    input  logic                     [                 1:0]                        m_rem_i,
    input  logic                                                                   feed_valid_i,
    output logic                                                                   feed_ready_o,
    input  irz_pkg::irz_gemm_feed_t                                                feed_i,
    output logic                                                                   info_valid_o,
    input  logic                                                                   info_ready_i,
    output irz_gemm_feed_pkg::info_t                                               info_o,
    input  logic                     [                 1:0]                        armed_i,
    input  logic                     [                 1:0][         BeatIdxW-1:0] written_i,
    output logic                                                                   free_valid_o,
    output logic                                                                   free_half_o,
    output logic                     [        BeatIdxW-1:0]                        free_beat_o,
    output logic                                                                   release_valid_o,
    output logic                                                                   release_half_o,
    output logic                                                                   rd_valid_o,
    output logic                                                                   rd_half_o,
    output logic                     [            RowW-1:0]                        rd_row_o,
    output logic                     [                 1:0]                        rd_banks_o,
    input  logic                     [                 1:0][irz_pkg::AxiDataW-1:0] rd_data_i,
    output logic                                                                   grp_valid_o,
    input  logic                                                                   grp_ready_i,
    output irz_pkg::irz_grp_load_t                                                 grp_o,
    output logic                                                                   idle_o
);

  import irz_pkg::*;
  import irz_gemm_feed_pkg::*;

  localparam int unsigned MemberDepth = 16;
  localparam int unsigned InfoDepth = 4;
  localparam int unsigned OutDepth = 3;
  localparam int unsigned WindowRows = 2 ** BlkRowTagW;
  localparam int unsigned EdgeW = BlkRowTagW + 1;
  localparam int unsigned OutCountW = $clog2(OutDepth + 1);
  localparam int unsigned Bf16BlockW = 256;
  localparam int unsigned Int8BlockW = 128;

  /* verilator lint_off UNUSEDSIGNAL */
  logic [1:0] feed_count;
  logic [$clog2(InfoDepth+1)-1:0] info_count;
  logic [$clog2(MemberDepth+1)-1:0] member_count;
  /* verilator lint_on UNUSEDSIGNAL */

  // feed input
  logic head_valid;
  logic head_ready;
  irz_gemm_feed_t head;

  logic feed_room;

  assign feed_ready_o = feed_room && !flush_i;

  irz_fifo #(
      .T    (irz_gemm_feed_t),
      .Depth(2)
  ) u_feed_fifo (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (flush_i),
      .in_valid_i (feed_valid_i && feed_ready_o),
      .in_ready_o (feed_room),
      .in_data_i  (feed_i),
      .out_valid_o(head_valid),
      .out_ready_i(head_ready),
      .out_data_o (head),
      .count_o    (feed_count)
  );

  // window and k-group position
  logic win_half_q;
  logic win_fifo_q;
  logic below_q;
  logic [EdgeW-1:0] edge_row_q;
  logic [GroupSlotW-1:0] slot_q;
  logic buf_q;
  logic [GroupSlots-2:0] mask_q;
  logic [BlkDimW:0] rows_left;
  logic [GroupSlots-1:0] members;
  logic [3:0] rmask;

  logic member_ready;
  logic member_push;
  member_t member_new;
  logic info_in_ready;
  logic info_push;
  info_t info_new;
  logic take;

  assign rows_left = {1'b0, m_rows_i} - {1'b0, head.win.row0};
  assign members   = {mask_q[GroupSlots-2:0], 1'b1};

  always_comb begin
    if (below_q) begin
      rmask = 4'h0;
    end else if (EdgeW'(head.row) < edge_row_q) begin
      rmask = 4'hf;
    end else if (EdgeW'(head.row) == edge_row_q) begin
      rmask = edge_mask(m_rem_i);
    end else begin
      rmask = 4'h0;
    end
  end

  always_comb begin
    member_new.win_end = (head.kind == FeedWinEnd);
    member_new.half = win_half_q;
    member_new.fifo = win_fifo_q;
    member_new.first_beat = beat_floor(PosEndW'(head.pos), elem_shift_i);
    member_new.two_beats = (elem_shift_i == 3'd3);
    case (elem_shift_i)
      3'd1: member_new.sub = {1'b0, head.pos[0]};
      3'd0: member_new.sub = head.pos[1:0];
      default: member_new.sub = 2'd0;
    endcase
    member_new.slot = slot_q;
    member_new.group_buf = buf_q;
    member_new.last = head.last;
    member_new.rmask = rmask;
    member_new.row = head.row;

    info_new.win = head.win;
    info_new.members = members;
    info_new.count = MemberCountW'(slot_q) + MemberCountW'(1);
    info_new.group_buf = buf_q;
    case (head.kind)
      FeedWinStart: info_new.kind = InfoWinStart;
      FeedWinEnd: info_new.kind = InfoWinEnd;
      default: info_new.kind = InfoGroup;
    endcase
  end

  always_comb begin
    case (head.kind)
      FeedWinStart: head_ready = info_in_ready;
      FeedMember: head_ready = member_ready && (info_in_ready || !head.last);
      default: head_ready = member_ready && info_in_ready;
    endcase
  end

  assign take = head_valid && head_ready;
  assign member_push = take && (head.kind != FeedWinStart);
  assign info_push = take && ((head.kind != FeedMember) || head.last);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      slot_q <= '0;
      buf_q  <= 1'b0;
      mask_q <= '0;
    end else if (flush_i) begin
      slot_q <= '0;
      buf_q  <= 1'b0;
      mask_q <= '0;
    end else if (take && (head.kind == FeedMember)) begin
      if (head.last) begin
        slot_q <= '0;
        buf_q  <= !buf_q;
        mask_q <= '0;
      end else begin
        slot_q <= slot_q + GroupSlotW'(1);
        mask_q <= members[GroupSlots-2:0];
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (take && (head.kind == FeedWinStart)) begin
      win_half_q <= head.win.half;
      win_fifo_q <= head.win.fifo;
      below_q <= rows_left[BlkDimW];
      edge_row_q <= (rows_left[BlkDimW-1:0] > BlkDimW'(WindowRows)) ?
          EdgeW'(WindowRows) : EdgeW'(rows_left);
    end
  end

  irz_fifo #(
      .T    (info_t),
      .Depth(InfoDepth)
  ) u_info_fifo (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (flush_i),
      .in_valid_i (info_push),
      .in_ready_o (info_in_ready),
      .in_data_i  (info_new),
      .out_valid_o(info_valid_o),
      .out_ready_i(info_ready_i),
      .out_data_o (info_o),
      .count_o    (info_count)
  );

  // members waiting for their A block
  logic queued_valid;
  logic queued_pop;
  member_t queued;

  irz_fifo #(
      .T    (member_t),
      .Depth(MemberDepth)
  ) u_member_fifo (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (flush_i),
      .in_valid_i (member_push),
      .in_ready_o (member_ready),
      .in_data_i  (member_new),
      .out_valid_o(queued_valid),
      .out_ready_i(queued_pop),
      .out_data_o (queued),
      .count_o    (member_count)
  );

  // A buffer read
  logic [BeatIdxW-1:0] last_beat;
  logic present;
  logic credit;
  logic issue;
  logic closing;
  logic [OutCountW-1:0] out_count;
  logic data_valid_q;
  logic data_bank_q;
  logic [1:0] data_sub_q;
  logic [GroupSlotW-1:0] data_slot_q;
  logic data_buf_q;
  logic data_last_q;
  logic [3:0] data_rmask_q;
  logic [BlkRowTagW-1:0] data_row_q;

  assign last_beat = {queued.first_beat[BeatIdxW-1:1], queued.first_beat[0] | queued.two_beats};
  assign present = symbolic_i || (armed_i[queued.half] && (last_beat < written_i[queued.half]));
  assign credit = (32'(out_count) + 32'(data_valid_q)) < OutDepth;
  assign issue = queued_valid && !queued.win_end && present && credit;
  assign closing = queued_valid && queued.win_end && (symbolic_i || armed_i[queued.half]);
  assign queued_pop = issue || closing;

  assign rd_valid_o = issue && !symbolic_i;
  assign rd_half_o = queued.half;
  assign rd_row_o = queued.first_beat[SlotW-1:1];
  assign rd_banks_o = queued.two_beats ? 2'b11 : (queued.first_beat[0] ? 2'b10 : 2'b01);

  // entries below the oldest waiting member of a fifo window are free
  assign free_valid_o = queued_valid && !queued.win_end && queued.fifo && armed_i[queued.half] &&
      !symbolic_i;
  assign free_half_o = queued.half;
  assign free_beat_o = queued.first_beat;

  // a window without members must still wait for its own arm before it releases the half
  assign release_valid_o = closing && !symbolic_i;
  assign release_half_o = queued.half;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      data_valid_q <= 1'b0;
    end else if (flush_i) begin
      data_valid_q <= 1'b0;
    end else begin
      data_valid_q <= issue;
    end
  end

  always_ff @(posedge clk_i) begin
    if (issue) begin
      data_bank_q  <= queued.first_beat[0];
      data_sub_q   <= queued.sub;
      data_slot_q  <= queued.slot;
      data_buf_q   <= queued.group_buf;
      data_last_q  <= queued.last;
      data_rmask_q <= queued.rmask;
      data_row_q   <= queued.row;
    end
  end

  // block select and group load
  irz_grp_load_t load;
  /* verilator lint_off UNUSEDSIGNAL */
  logic out_room;
  /* verilator lint_on UNUSEDSIGNAL */
  logic out_valid;
  logic [AxiDataW-1:0] beat;

  assign beat = rd_data_i[data_bank_q];

  always_comb begin
    load.group_buf = data_buf_q;
    load.slot = data_slot_q;
    load.last = data_last_q;
    load.rmask = data_rmask_q;
    load.row = data_row_q;
    if (symbolic_i) begin
      load.a = '0;
    end else begin
      case (elem_shift_i)
        3'd3: load.a = {rd_data_i[1], rd_data_i[0]};
        3'd2: load.a = RawBlockW'(beat);
        3'd1: load.a = RawBlockW'(beat[data_sub_q[0]*Bf16BlockW+:Bf16BlockW]);
        default: load.a = RawBlockW'(beat[data_sub_q*Int8BlockW+:Int8BlockW]);
      endcase
    end
  end

  irz_fifo #(
      .T    (irz_grp_load_t),
      .Depth(OutDepth)
  ) u_grp_fifo (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (flush_i),
      .in_valid_i (data_valid_q),
      .in_ready_o (out_room),
      .in_data_i  (load),
      .out_valid_o(out_valid),
      .out_ready_i(grp_ready_i && grp_valid_o),
      .out_data_o (grp_o),
      .count_o    (out_count)
  );

  assign grp_valid_o = out_valid && !flush_i;
  assign idle_o = !head_valid && !info_valid_o && !queued_valid && !data_valid_q && !out_valid;

`ifndef SYNTHESIS
  group_size_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni || flush_i)
      take && head.kind == FeedMember && slot_q == '1 |-> head.last);
  group_closed_at_end_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni || flush_i)
      take && head.kind != FeedMember |-> slot_q == '0);
  load_has_room_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni || flush_i) data_valid_q |-> out_room);
  fifo_positions_ascend_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni || flush_i)
      issue && queued.fifo |=> !free_valid_o || free_half_o != $past(
      queued.half
  ) || $signed(
      free_beat_o - $past(queued.first_beat)
  ) >= 0);
`endif

endmodule
