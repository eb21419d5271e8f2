module irz_bcache #(
    parameter irz_pkg::irz_cfg_t Cfg = irz_pkg::IrzDefaultCfg
) (
    input  logic                          clk_i,
    input  logic                          rst_ni,
    input  logic                          cmd_start_i,
    input  irz_pkg::irz_cmd_t             cmd_i,
    input  logic                          kill_i,
    output logic                          idle_o,
    input  logic                          kgrp_valid_i,
    output logic                          kgrp_ready_o,
    input  irz_pkg::irz_gemm_kgrp_t       kgrp_i,
    input  logic                          bcol_valid_i,
    output logic                          bcol_ready_o,
    input  irz_pkg::irz_gemm_bcol_t       bcol_i,
    output logic                    [3:0] fill_rd_req_valid_o,
    input  logic                    [3:0] fill_rd_req_ready_i,
    output irz_pkg::irz_rd_req_t          fill_rd_req_o      [4],
    input  logic                    [3:0] fill_rd_rsp_valid_i,
    output logic                    [3:0] fill_rd_rsp_ready_o,
    input  irz_pkg::irz_rd_rsp_t          fill_rd_rsp_i      [4],
    output logic                          bblk_valid_o,
    input  logic                          bblk_ready_i,
    output irz_pkg::irz_gemm_bblk_t       bblk_o
);

  import irz_pkg::*;
  import irz_bcache_pkg::*;

  localparam int unsigned SlotW = $clog2(Cfg.BcacheLines);
  localparam int unsigned Ahead = Cfg.Lookahead;
  localparam int unsigned AheadW = $clog2(Ahead);
  localparam int unsigned AheadCountW = $clog2(Ahead + 1);
  // pinned lines and k-groups between the tag check and delivery
  localparam int unsigned PinDepth = 4 * Cfg.Lookahead;

  // byte address fields
  localparam int unsigned LineLsb = $clog2(GranuleBytes);
  localparam int unsigned BeatLsb = $clog2(BeatBytes);
  localparam logic [BeatIdxW-1:0] LastBeat = '1;

  logic                                       rst_n;
  logic                                       start;
  /* verilator lint_off UNUSEDSIGNAL */
  irz_cmd_t                                   cmd;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                                       kill;
  logic                                       clear;
  logic                                       active_q;
  irz_dtype_e                                 cmd_dtype;
  logic              [                   2:0] cmd_shift;
  logic              [                   3:0] fill_rsp_ready;

  // command
  logic                                       symbolic_q;
  logic                                       fp64_q;
  logic              [                   1:0] blk_shift_q;
  logic              [                   1:0] unit_shift_q;
  logic              [           LineLsb-1:0] base_low_q;
  logic              [         LineAddrW-1:0] base_line_q;
  logic              [          RelLineW-1:0] end_rel_q;
  logic              [          BeatIdxW-1:0] end_beat_q;
  /* verilator lint_off UNUSEDSIGNAL */
  logic              [           OffsetW-1:0] array_last;
  logic              [           OffsetW-1:0] in2_last;
  /* verilator lint_on UNUSEDSIGNAL */

  // k-group input stages
  logic                                       in1_valid_q;
  irz_gemm_kgrp_t                             in1_q;
  logic                                       in1_move;
  logic                                       in2_valid_q;
  logic              [           OffsetW-1:0] in2_offset_q;
  logic              [           BlkIdxW-1:0] in2_count_q;
  logic              [                   3:0] in2_kmask_q;
  logic              [              KeyW-1:0] in2_key_q;
  logic                                       in2_move;
  irz_bcache_ahead_t                          ahead_in;

  // lookahead
  logic              [              KeyW-1:0] keys_q          [Ahead];
  logic              [             Ahead-1:0] key_valid_q;
  logic              [            AheadW-1:0] key_head_q;
  logic              [            AheadW-1:0] key_tail_q;
  logic              [       AheadCountW-1:0] key_count_q;
  logic                                       key_pop;
  logic                                       ahead_in_ready;
  logic                                       ahead_valid;
  irz_bcache_ahead_t                          ahead_head;
  logic              [   $clog2(Ahead+1)-1:0] ahead_count;

  // line walk of the k-group under check
  logic                                       cur_valid_q;
  logic              [          RelLineW-1:0] cur_rel_q;
  logic              [          RelLineW-1:0] cur_rel_last_q;
  logic              [         LineAddrW-1:0] cur_line_q;
  logic              [              KeyW-1:0] cur_key_q;
  irz_bcache_look_t                           look;
  logic                                       look_ready;
  logic                                       look_take;
  logic                                       cur_done;
  logic                                       load;

  // queues to delivery
  logic                                       dgrp_in_ready;
  logic                                       dgrp_valid;
  logic                                       dgrp_ready;
  irz_bcache_dgrp_t                           dgrp_head;
  logic              [$clog2(PinDepth+1)-1:0] dgrp_count;
  logic                                       pin_push;
  logic                                       pin_in_ready;
  logic              [             SlotW-1:0] pin_push_slot;
  logic                                       pin_valid;
  logic                                       pin_ready;
  logic              [             SlotW-1:0] pin_slot;
  logic              [$clog2(PinDepth+1)-1:0] pin_count;

  // fills and data
  logic              [                   3:0] fill_valid;
  logic              [                   3:0] fill_ready;
  logic              [             SlotW-1:0] fill_slot;
  logic              [         LineAddrW-1:0] fill_line;
  logic              [                   1:0] fill_first_beat;
  logic              [                   1:0] fill_last_beat;
  logic                                       unpin_valid;
  logic              [             SlotW-1:0] unpin_slot;
  logic              [                   3:0] done_valid;
  logic              [             SlotW-1:0] done_slot       [    4];
  logic              [   Cfg.BcacheLines-1:0] filled;
  logic              [                   3:0] wr_valid;
  logic              [                   3:0] wr_grant;
  logic              [             SlotW-1:0] wr_slot         [    4];
  logic              [                   1:0] wr_beat         [    4];
  logic              [          AxiDataW-1:0] wr_data         [    4];
  logic                                       rd_valid;
  logic              [             SlotW-1:0] rd_slot;
  logic              [                   1:0] rd_beat;
  logic              [          AxiDataW-1:0] rd_data;
  logic                                       bcol_in_ready;
  logic                                       bcol_valid;
  logic                                       bcol_ready;
  irz_gemm_bcol_t                             bcol;
  logic                                       tags_busy;
  logic                                       fill_busy;
  logic                                       deliver_busy;

  // reset stage and command boundary
  irz_rst_stage u_rst_stage (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .rst_no(rst_n)
  );

  irz_cmd_reg u_cmd_reg (
      .clk_i      (clk_i),
      .rst_ni     (rst_n),
      .cmd_start_i(cmd_start_i),
      .cmd_i      (cmd_i),
      .kill_i     (kill_i),
      .cmd_start_o(start),
      .cmd_o      (cmd),
      .kill_o     (kill)
  );

  assign clear = start || kill;

  // no input is taken while in reset, including a kill held through it
  always_ff @(posedge clk_i or negedge rst_n) begin
    if (!rst_n) begin
      active_q <= 1'b0;
    end else begin
      active_q <= 1'b1;
    end
  end

  // command fields, held until the next start
  assign cmd_dtype = irz_dtype_e'(cmd.desc.dtype);
  assign cmd_shift = elem_shift_in(cmd_dtype);
  assign array_last = OffsetW'(cmd.desc.b_values[LineLsb-1:0]) +
      (OffsetW'(cmd.desc.b_nnz[BlkIdxW-1:0]) << (4 + cmd_shift)) - OffsetW'(1);

  always_ff @(posedge clk_i or negedge rst_n) begin
    if (!rst_n) begin
      symbolic_q <= 1'b0;
      fp64_q <= 1'b0;
      blk_shift_q <= '0;
      unit_shift_q <= '0;
    end else if (start) begin
      symbolic_q <= (cmd.desc.opcode == OpSymbolic);
      fp64_q <= (cmd_dtype == TypeFp64);
      blk_shift_q <= cmd_shift[1:0];
      unit_shift_q <= (cmd_dtype == TypeFp64) ? 2'd2 : cmd_shift[1:0];
    end
  end

  always_ff @(posedge clk_i) begin
    if (start) begin
      base_low_q  <= cmd.desc.b_values[LineLsb-1:0];
      base_line_q <= cmd.desc.b_values[AxiAddrW-1:LineLsb];
      end_rel_q   <= array_last[OffsetW-1:LineLsb];
      end_beat_q  <= array_last[LineLsb-1:BeatLsb];
    end
  end

  // input stages, block offset then line range
  assign in1_move = in1_valid_q && (!in2_valid_q || in2_move);
  assign kgrp_ready_o = active_q && (kill || (!start && (!in1_valid_q || in1_move)));

  always_ff @(posedge clk_i or negedge rst_n) begin
    if (!rst_n) begin
      in1_valid_q <= 1'b0;
      in2_valid_q <= 1'b0;
    end else if (clear) begin
      in1_valid_q <= 1'b0;
      in2_valid_q <= 1'b0;
    end else begin
      if (kgrp_ready_o) begin
        in1_valid_q <= kgrp_valid_i;
      end
      if (!in2_valid_q || in2_move) begin
        in2_valid_q <= in1_valid_q;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (kgrp_ready_o && kgrp_valid_i) begin
      in1_q <= kgrp_i;
    end
    if (in1_move) begin
      in2_offset_q <= (OffsetW'(in1_q.b_first) << (4 + blk_shift_q)) + OffsetW'(base_low_q);
      in2_count_q <= in1_q.b_count;
      in2_kmask_q <= in1_q.kmask;
      in2_key_q <= in1_q.k[KeyW-1:0];
    end
  end

  assign in2_last = in2_offset_q + (OffsetW'(in2_count_q) << (4 + blk_shift_q)) - OffsetW'(1);
  assign in2_move = in2_valid_q && (key_count_q != AheadCountW'(Ahead)) && ahead_in_ready;

  assign ahead_in = '{
          key: in2_key_q,
          kmask: in2_kmask_q,
          rel_first: in2_offset_q[OffsetW-1:LineLsb],
          rel_last: in2_last[OffsetW-1:LineLsb],
          offset: in2_offset_q[LineLsb-1:0],
          unit_count: fp64_q ? {in2_count_q, 1'b0} : UnitCountW'(in2_count_q)
      };

  // lookahead keys in flops for the next-use match, the rest in a queue
  irz_fifo_ram #(
      .T    (irz_bcache_ahead_t),
      .Depth(Ahead)
  ) u_ahead (
      .clk_i      (clk_i),
      .rst_ni     (rst_n),
      .flush_i    (clear),
      .in_valid_i (in2_move),
      .in_ready_o (ahead_in_ready),
      .in_data_i  (ahead_in),
      .out_valid_o(ahead_valid),
      .out_ready_i(load),
      .out_data_o (ahead_head),
      .count_o    (ahead_count)
  );

  always_ff @(posedge clk_i or negedge rst_n) begin
    if (!rst_n) begin
      key_valid_q <= '0;
      key_head_q  <= '0;
      key_tail_q  <= '0;
      key_count_q <= '0;
    end else if (clear) begin
      key_valid_q <= '0;
      key_head_q  <= '0;
      key_tail_q  <= '0;
      key_count_q <= '0;
    end else begin
      if (in2_move) begin
        key_valid_q[key_tail_q] <= 1'b1;
        key_tail_q <= key_tail_q + 1'b1;
      end
      if (key_pop) begin
        key_valid_q[key_head_q] <= 1'b0;
        key_head_q <= key_head_q + 1'b1;
      end
      if (in2_move && !key_pop) begin
        key_count_q <= key_count_q + 1'b1;
      end else if (key_pop && !in2_move) begin
        key_count_q <= key_count_q - 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (in2_move) begin
      keys_q[key_tail_q] <= in2_key_q;
    end
  end

  // line walk, a key leaves the lookahead once its last line is checked
  assign look = '{
          rel: cur_rel_q,
          line: cur_line_q,
          key: cur_key_q,
          first_beat: (cur_rel_q == '0) ? base_low_q[LineLsb-1:BeatLsb] : '0,
          last_beat: (cur_rel_q == end_rel_q) ? end_beat_q : LastBeat
      };
  assign look_take = cur_valid_q && look_ready;
  assign cur_done = look_take && (cur_rel_q == cur_rel_last_q);
  assign load = ahead_valid && dgrp_in_ready && (!cur_valid_q || cur_done) && !clear;
  assign key_pop = cur_done || (load && symbolic_q);

  always_ff @(posedge clk_i or negedge rst_n) begin
    if (!rst_n) begin
      cur_valid_q <= 1'b0;
    end else if (clear) begin
      cur_valid_q <= 1'b0;
    end else if (load) begin
      cur_valid_q <= !symbolic_q;
    end else if (cur_done) begin
      cur_valid_q <= 1'b0;
    end
  end

  always_ff @(posedge clk_i) begin
    if (load) begin
      cur_rel_q <= ahead_head.rel_first;
      cur_rel_last_q <= ahead_head.rel_last;
      cur_line_q <= base_line_q + LineAddrW'(ahead_head.rel_first);
      cur_key_q <= ahead_head.key;
    end else if (look_take) begin
      cur_rel_q  <= cur_rel_q + 1'b1;
      cur_line_q <= cur_line_q + 1'b1;
    end
  end

  irz_bcache_tags #(
      .Cfg(Cfg)
  ) u_tags (
      .clk_i            (clk_i),
      .rst_ni           (rst_n),
      .clear_i          (clear),
      .look_valid_i     (cur_valid_q),
      .look_ready_o     (look_ready),
      .look_i           (look),
      .key_valid_i      (key_valid_q),
      .keys_i           (keys_q),
      .key_head_i       (key_head_q),
      .pin_valid_o      (pin_push),
      .pin_ready_i      (pin_in_ready),
      .pin_slot_o       (pin_push_slot),
      .fill_valid_o     (fill_valid),
      .fill_ready_i     (fill_ready),
      .fill_slot_o      (fill_slot),
      .fill_line_o      (fill_line),
      .fill_first_beat_o(fill_first_beat),
      .fill_last_beat_o (fill_last_beat),
      .unpin_valid_i    (unpin_valid),
      .unpin_slot_i     (unpin_slot),
      .done_valid_i     (done_valid),
      .done_slot_i      (done_slot),
      .filled_o         (filled),
      .busy_o           (tags_busy)
  );

  // k-groups and pinned lines on their way to delivery
  irz_fifo_ram #(
      .T    (irz_bcache_dgrp_t),
      .Depth(PinDepth)
  ) u_dgrp (
      .clk_i(clk_i),
      .rst_ni(rst_n),
      .flush_i(clear),
      .in_valid_i(load),
      .in_ready_o(dgrp_in_ready),
      .in_data_i(
      '{kmask: ahead_head.kmask, offset: ahead_head.offset, unit_count: ahead_head.unit_count}
      ),
      .out_valid_o(dgrp_valid),
      .out_ready_i(dgrp_ready),
      .out_data_o(dgrp_head),
      .count_o(dgrp_count)
  );

  irz_fifo_ram #(
      .T    (logic [SlotW-1:0]),
      .Depth(PinDepth)
  ) u_pins (
      .clk_i      (clk_i),
      .rst_ni     (rst_n),
      .flush_i    (clear),
      .in_valid_i (pin_push),
      .in_ready_o (pin_in_ready),
      .in_data_i  (pin_push_slot),
      .out_valid_o(pin_valid),
      .out_ready_i(pin_ready),
      .out_data_o (pin_slot),
      .count_o    (pin_count)
  );

  irz_bcache_fill #(
      .Cfg(Cfg)
  ) u_fill (
      .clk_i           (clk_i),
      .rst_ni          (rst_n),
      .clear_i         (clear),
      .kill_i          (kill),
      .req_valid_i     (fill_valid),
      .req_ready_o     (fill_ready),
      .req_slot_i      (fill_slot),
      .req_line_i      (fill_line),
      .req_first_beat_i(fill_first_beat),
      .req_last_beat_i (fill_last_beat),
      .rd_req_valid_o  (fill_rd_req_valid_o),
      .rd_req_ready_i  (fill_rd_req_ready_i),
      .rd_req_o        (fill_rd_req_o),
      .rd_rsp_valid_i  (fill_rd_rsp_valid_i),
      .rd_rsp_ready_o  (fill_rsp_ready),
      .rd_rsp_i        (fill_rd_rsp_i),
      .wr_valid_o      (wr_valid),
      .wr_grant_i      (wr_grant),
      .wr_slot_o       (wr_slot),
      .wr_beat_o       (wr_beat),
      .wr_data_o       (wr_data),
      .done_valid_o    (done_valid),
      .done_slot_o     (done_slot),
      .busy_o          (fill_busy)
  );

  irz_bcache_data #(
      .Cfg(Cfg)
  ) u_data (
      .clk_i     (clk_i),
      .rst_ni    (rst_n),
      .rd_valid_i(rd_valid),
      .rd_slot_i (rd_slot),
      .rd_beat_i (rd_beat),
      .rd_data_o (rd_data),
      .wr_valid_i(wr_valid),
      .wr_grant_o(wr_grant),
      .wr_slot_i (wr_slot),
      .wr_beat_i (wr_beat),
      .wr_data_i (wr_data)
  );

  // the column stream is registered, so the fetcher's valid never reaches the fill responses
  irz_skid_flush #(
      .T(irz_gemm_bcol_t)
  ) u_bcol_skid (
      .clk_i      (clk_i),
      .rst_ni     (rst_n),
      .flush_i    (clear),
      .in_valid_i (bcol_valid_i && bcol_ready_o),
      .in_ready_o (bcol_in_ready),
      .in_data_i  (bcol_i),
      .out_valid_o(bcol_valid),
      .out_ready_i(bcol_ready),
      .out_data_o (bcol)
  );

  irz_bcache_deliver #(
      .Cfg(Cfg)
  ) u_deliver (
      .clk_i        (clk_i),
      .rst_ni       (rst_n),
      .clear_i      (clear),
      .symbolic_i   (symbolic_q),
      .fp64_i       (fp64_q),
      .unit_shift_i (unit_shift_q),
      .dgrp_valid_i (dgrp_valid),
      .dgrp_ready_o (dgrp_ready),
      .dgrp_i       (dgrp_head),
      .pin_valid_i  (pin_valid),
      .pin_ready_o  (pin_ready),
      .pin_slot_i   (pin_slot),
      .filled_i     (filled),
      .bcol_valid_i (bcol_valid),
      .bcol_ready_o (bcol_ready),
      .bcol_i       (bcol),
      .rd_valid_o   (rd_valid),
      .rd_slot_o    (rd_slot),
      .rd_beat_o    (rd_beat),
      .rd_data_i    (rd_data),
      .unpin_valid_o(unpin_valid),
      .unpin_slot_o (unpin_slot),
      .bblk_valid_o (bblk_valid_o),
      .bblk_ready_i (bblk_ready_i),
      .bblk_o       (bblk_o),
      .busy_o       (deliver_busy)
  );

  // input taken during a kill is dropped, and none is taken in the cycle of the start
  assign bcol_ready_o = active_q && (kill || (!start && bcol_in_ready));
  assign fill_rd_rsp_ready_o = active_q ? fill_rsp_ready : 4'b0000;

  assign idle_o = !in1_valid_q && !in2_valid_q && (key_count_q == '0) && !cur_valid_q &&
      !tags_busy && (dgrp_count == '0) && (pin_count == '0) && !fill_busy && !deliver_busy &&
      (ahead_count == '0) && !bcol_valid && bcol_in_ready;

`ifndef SYNTHESIS
  property p_kgrp_hold;
    @(posedge clk_i) disable iff (!rst_n || kill_i || kill)
    kgrp_valid_i && !kgrp_ready_o |=> kgrp_valid_i && $stable(
        kgrp_i
    );
  endproperty
  assume property (p_kgrp_hold);

  property p_bcol_hold;
    @(posedge clk_i) disable iff (!rst_n || kill_i || kill)
    bcol_valid_i && !bcol_ready_o |=> bcol_valid_i && $stable(
        bcol_i
    );
  endproperty
  assume property (p_bcol_hold);

  property p_kgrp_nonempty;
    @(posedge clk_i) disable iff (!rst_n || kill_i || kill) kgrp_valid_i |-> kgrp_i.b_count != '0;
  endproperty
  assume property (p_kgrp_nonempty);

  property p_keys_cover_queue;
    @(posedge clk_i) disable iff (!rst_n) AheadCountW'(ahead_count) <= key_count_q;
  endproperty
  assert property (p_keys_cover_queue);

  property p_bblk_hold;
    @(posedge clk_i) disable iff (!rst_n || kill)
    bblk_valid_o && !bblk_ready_i |=> bblk_valid_o && $stable(
        bblk_o
    );
  endproperty
  assert property (p_bblk_hold);

  property p_idle_quiet;
    @(posedge clk_i) disable iff (!rst_n) idle_o |-> (fill_rd_req_valid_o == '0) && !bblk_valid_o;
  endproperty
  assert property (p_idle_quiet);

  // shadow of the directory: the line each slot was filled for, fills outstanding, and the pin
  // queue with the line of each check
  localparam int unsigned PinPtrW = $clog2(PinDepth);

  logic [LineAddrW-1:0] slot_line_q[Cfg.BcacheLines];
  logic [Cfg.BcacheLines-1:0] fill_open_q;
  logic [LineAddrW-1:0] pin_line_q[PinDepth];
  logic [SlotW-1:0] pin_entry_q[PinDepth];
  logic [PinPtrW-1:0] pin_head_q;
  logic [PinPtrW-1:0] pin_tail_q;
  logic [$clog2(PinDepth+1)-1:0] pin_used_q;
  logic [$clog2(PinDepth+1)-1:0] queued[Cfg.BcacheLines];
  logic [Cfg.BcacheLines-1:0] pins_match;
  logic pin_pop;

  assign pin_pop = pin_valid && pin_ready;

  always_ff @(posedge clk_i or negedge rst_n) begin
    if (!rst_n) begin
      fill_open_q <= '0;
      pin_head_q  <= '0;
      pin_tail_q  <= '0;
      pin_used_q  <= '0;
    end else if (clear) begin
      fill_open_q <= '0;
      pin_head_q  <= '0;
      pin_tail_q  <= '0;
      pin_used_q  <= '0;
    end else begin
      if (pin_push && !pin_pop) begin
        pin_used_q <= pin_used_q + 1'b1;
      end else if (pin_pop && !pin_push) begin
        pin_used_q <= pin_used_q - 1'b1;
      end
      for (int c = 0; c < 4; c++) begin
        if (done_valid[c]) begin
          fill_open_q[done_slot[c]] <= 1'b0;
        end
      end
      if (fill_valid != '0) begin
        fill_open_q[fill_slot] <= 1'b1;
      end
      if (pin_push) begin
        pin_tail_q <= pin_tail_q + 1'b1;
      end
      if (pin_pop) begin
        pin_head_q <= pin_head_q + 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (fill_valid != '0) begin
      slot_line_q[fill_slot] <= fill_line;
    end
    if (pin_push) begin
      pin_line_q[pin_tail_q]  <= u_tags.b_look_q.line;
      pin_entry_q[pin_tail_q] <= pin_push_slot;
    end
  end

  always_comb begin
    for (int s = 0; s < Cfg.BcacheLines; s++) begin
      queued[s] = '0;
    end
    for (int e = 0; e < PinDepth; e++) begin
      if (e < int'(pin_used_q)) begin
        queued[pin_entry_q[PinPtrW'(int'(pin_head_q) + e)]] =
            queued[pin_entry_q[PinPtrW'(int'(pin_head_q) + e)]] + 1'b1;
      end
    end
    for (int s = 0; s < Cfg.BcacheLines; s++) begin
      pins_match[s] = (u_tags.pins_q[s] == PinW'(queued[s]));
    end
  end

  // a victim never has a fill outstanding, every pin is one pin queue entry, and a delivery reads
  // the line its check was made for
  property p_victim_not_filling;
    @(posedge clk_i) disable iff (!rst_n || clear) fill_valid != '0 |-> !fill_open_q[fill_slot];
  endproperty
  assert property (p_victim_not_filling);

  property p_pins_match_queue;
    @(posedge clk_i) disable iff (!rst_n || clear) &pins_match;
  endproperty
  assert property (p_pins_match_queue);

  property p_delivery_line;
    @(posedge clk_i) disable iff (!rst_n || clear)
    pin_pop |-> slot_line_q[pin_slot] == pin_line_q[pin_head_q];
  endproperty
  assert property (p_delivery_line);
`endif

endmodule
