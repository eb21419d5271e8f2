module irz_spmv_idx_buf #(
    parameter irz_pkg::irz_cfg_t Cfg = irz_pkg::IrzDefaultCfg,
    localparam int unsigned NumCtx = Cfg.SpmvCtxPerUnit,
    localparam int unsigned CtxW = $clog2(NumCtx),
    localparam int unsigned LookW = $clog2(2 * Cfg.Lookahead),
    localparam int unsigned SlotW = $clog2(Cfg.GatherLines)
) (
    input  logic                                                 clk_i,
    input  logic                                                 rst_ni,
    input  logic                                                 clear_i,
    /* verilator lint_off UNUSEDSIGNAL */
    input  irz_pkg::irz_cmd_t                                    cmd_i,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic                                                 busy_o,
    // reservations made by index requests
    input  logic                                                 reserve_valid_i,
    input  logic                        [              CtxW-1:0] reserve_ctx_i,
    // counts never exceed one granule of indices
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic                        [irz_pkg::IdxCountW-1:0] reserve_count_i,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic                        [               LookW:0] free_o              [NumCtx],
    input  logic                                                 beat_reserve_valid_i,
    input  logic                        [                   2:0] beat_reserve_beats_i,
    output logic                                                 beat_room_o,
    // index beats of this unit
    input  logic                                                 beat_valid_i,
    output logic                                                 beat_ready_o,
    input  irz_pkg::irz_spmv_idx_beat_t                          beat_i,
    // gather tag lookup
    output logic                                                 look_valid_o,
    output logic                        [                  31:0] look_line_o,
    input  logic                                                 look_grant_i,
    input  logic                        [             SlotW-1:0] look_slot_i,
    input  logic                        [   Cfg.GatherLines-1:0] filled_i,
    input  logic                                                 fill_valid_i,
    input  logic                        [             SlotW-1:0] fill_slot_i,
    // head entry of every context
    output logic                        [            NumCtx-1:0] head_ready_o,
    output logic                        [                   5:0] head_off_o          [NumCtx],
    output logic                        [            NumCtx-1:0] head_edge_o,
    input  logic                                                 head_pop_i,
    input  logic                        [              CtxW-1:0] head_pop_ctx_i,
    // x block of every head, read from the gather banks ahead of the pick
    output logic                                                 xrd_valid_o,
    output logic                        [             SlotW-1:0] xrd_slot_o,
    output logic                        [                   5:0] xrd_off_o,
    input  logic                                                 xrd_grant_i,
    input  logic                        [             2*128-1:0] xrd_data_i,
    input  logic                                                 xbuf_read_i,
    input  logic                        [              CtxW-1:0] xbuf_ctx_i,
    output logic                        [             2*128-1:0] xbuf_data_o
);

  import irz_pkg::*;

  // twice the request size, so a full-granule request leaves as many indices queued
  localparam int unsigned Look = 2 * Cfg.Lookahead;
  localparam int unsigned RamDepth = NumCtx * Look;
  localparam int unsigned BeatDepth = 64;
  localparam int unsigned BeatCountW = $clog2(BeatDepth + 1);

  typedef struct packed {
    logic [SlotW-1:0] slot;
    logic [5:0]       off;
    logic             edge_block;
  } entry_t;

  typedef struct packed {
    logic [CtxW-1:0] ctx;
    logic [31:0]     line;
    logic [5:0]      off;
    logic            edge_block;
  } look_t;

  logic                                         beat_valid;
  logic                                         beat_pop;
  irz_spmv_idx_beat_t                           beat;
  /* verilator lint_off UNUSEDSIGNAL */
  logic               [$clog2(BeatDepth+1)-1:0] beat_count;
  /* verilator lint_on UNUSEDSIGNAL */
  logic               [         BeatCountW-1:0] beat_resv_q;
  logic                                         mid_q;
  logic               [            IdxPosW-1:0] pos_q;
  logic               [            IdxPosW-1:0] pos;
  logic               [                   31:0] index;
  logic               [                    2:0] shift_in_q;
  logic                                         l1_valid_q;
  look_t                                        l1_q;
  logic                                         l1_load;
  logic                                         l1_write;

  logic               [                LookW:0] resv_q        [NumCtx];
  logic               [              LookW-1:0] wptr_q        [NumCtx];
  logic               [              LookW-1:0] rptr_q        [NumCtx];
  logic               [                LookW:0] count_q       [NumCtx];
  logic               [             NumCtx-1:0] head_valid_q;
  logic               [             NumCtx-1:0] head_xready_q;
  logic               [             NumCtx-1:0] head_xhave_q;
  logic               [             NumCtx-1:0] head_xpend_q;
  logic               [             NumCtx-1:0] loading_q;
  entry_t                                       head_q        [NumCtx];

  logic               [             NumCtx-1:0] refill_req;
  logic               [             NumCtx-1:0] refill_grant;
  logic               [               CtxW-1:0] refill_ctx;
  logic                                         refill;
  logic                                         load_valid_q;
  logic               [               CtxW-1:0] load_ctx_q;
  entry_t                                       ram_rdata;
  entry_t                                       load_entry;

  // head x reads
  logic               [             NumCtx-1:0] xwant;
  logic               [             NumCtx-1:0] xwant_grant;
  logic               [               CtxW-1:0] xwant_ctx;
  logic                                         xreq_load;
  logic                                         xreq_valid_q;
  logic               [               CtxW-1:0] xreq_ctx_q;
  logic               [              SlotW-1:0] xreq_slot_q;
  logic               [                    5:0] xreq_off_q;
  logic                                         xwr_valid_q;
  logic               [               CtxW-1:0] xwr_ctx_q;

  // Every beat has a slot reserved when its request is issued, so a unit that falls behind
  // never stalls the index beats shared with the other units.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      beat_resv_q <= '0;
    end else if (clear_i) begin
      beat_resv_q <= '0;
    end else begin
      beat_resv_q <= beat_resv_q + (beat_reserve_valid_i ? BeatCountW'(beat_reserve_beats_i) : '0) -
          BeatCountW'(beat_pop);
    end
  end

  // the reservation lands a cycle after the request is picked, so room is left for two bursts
  assign beat_room_o = (beat_resv_q <= BeatCountW'(BeatDepth - 2 * MaxBurstBeats));

  irz_fifo_ram #(
      .T    (irz_spmv_idx_beat_t),
      .Depth(BeatDepth)
  ) u_beats (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (clear_i),
      .in_valid_i (beat_valid_i),
      .in_ready_o (beat_ready_o),
      .in_data_i  (beat_i),
      .out_valid_o(beat_valid),
      .out_ready_i(beat_pop),
      .out_data_o (beat),
      .count_o    (beat_count)
  );

  // command constants, loaded at every clear
  logic [31:0] index_last_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      shift_in_q   <= '0;
      index_last_q <= '0;
    end else if (clear_i) begin
      shift_in_q   <= elem_shift_in(irz_dtype_e'(cmd_i.desc.dtype));
      index_last_q <= 32'(cmd_i.kb) - 32'd1;
    end
  end

  // one index per cycle into the lookup register
  assign pos = mid_q ? pos_q : beat.first_pos;
  assign index = beat.index[pos];
  assign l1_load = beat_valid && (!l1_valid_q || look_grant_i);
  assign beat_pop = l1_load && (pos == beat.last_pos);
  assign l1_write = l1_valid_q && look_grant_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      mid_q <= 1'b0;
      pos_q <= '0;
      l1_valid_q <= 1'b0;
    end else if (clear_i) begin
      mid_q <= 1'b0;
      l1_valid_q <= 1'b0;
    end else begin
      if (l1_load) begin
        mid_q <= !beat_pop;
        pos_q <= pos + 1'b1;
      end
      if (l1_load) begin
        l1_valid_q <= 1'b1;
      end else if (look_grant_i) begin
        l1_valid_q <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (l1_load) begin
      l1_q.ctx <= CtxW'(beat.ctx);
      l1_q.line <= index >> (3'd4 - shift_in_q);
      l1_q.off <= 6'(index << (3'd2 + shift_in_q));
      l1_q.edge_block <= (index == index_last_q);
    end
  end

  assign look_valid_o = l1_valid_q;
  assign look_line_o  = l1_q.line;

  // lookahead entries, one ring per context
  irz_ram_1r1w #(
      .Width($bits(entry_t)),
      .Depth(RamDepth)
  ) u_ram (
      .clk_i  (clk_i),
      .we_i   (l1_write),
      .waddr_i({l1_q.ctx, wptr_q[l1_q.ctx]}),
      .wdata_i({look_slot_i, l1_q.off, l1_q.edge_block}),
      .re_i   (refill),
      .raddr_i({refill_ctx, rptr_q[refill_ctx]}),
      .rdata_o(ram_rdata)
  );

  // head refill
  always_comb begin
    for (int c = 0; c < NumCtx; c++) begin
      refill_req[c] = !head_valid_q[c] && !loading_q[c] && (count_q[c] != '0);
    end
  end

  irz_rr_arb #(
      .N(NumCtx)
  ) u_refill_arb (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .req_i      (refill_req),
      .grant_o    (refill_grant),
      .grant_idx_o(refill_ctx),
      .advance_i  (1'b1)
  );

  assign refill = |refill_req;
  assign load_entry = ram_rdata;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      load_valid_q <= 1'b0;
      load_ctx_q <= '0;
      head_valid_q <= '0;
      head_xready_q <= '0;
      head_xhave_q <= '0;
      head_xpend_q <= '0;
      loading_q <= '0;
      for (int c = 0; c < NumCtx; c++) begin
        resv_q[c]  <= '0;
        wptr_q[c]  <= '0;
        rptr_q[c]  <= '0;
        count_q[c] <= '0;
        head_q[c]  <= '0;
      end
    end else if (clear_i) begin
      load_valid_q <= 1'b0;
      head_valid_q <= '0;
      head_xready_q <= '0;
      head_xhave_q <= '0;
      head_xpend_q <= '0;
      loading_q <= '0;
      for (int c = 0; c < NumCtx; c++) begin
        resv_q[c]  <= '0;
        wptr_q[c]  <= '0;
        rptr_q[c]  <= '0;
        count_q[c] <= '0;
      end
    end else begin
      load_valid_q <= refill;
      load_ctx_q   <= refill_ctx;
      for (int c = 0; c < NumCtx; c++) begin
        logic written;
        logic read;
        written = l1_write && (l1_q.ctx == CtxW'(c));
        read = refill && refill_grant[c];
        if (written) begin
          wptr_q[c] <= wptr_q[c] + 1'b1;
        end
        if (read) begin
          rptr_q[c] <= rptr_q[c] + 1'b1;
          loading_q[c] <= 1'b1;
        end
        count_q[c] <= count_q[c] + (LookW + 1)'(written) - (LookW + 1)'(read);
        resv_q[c] <= resv_q[c] - (LookW + 1)'(read) +
            ((reserve_valid_i && (reserve_ctx_i == CtxW'(c))) ? (LookW + 1)'(reserve_count_i) : '0);

        // head register
        if (load_valid_q && (load_ctx_q == CtxW'(c))) begin
          loading_q[c] <= 1'b0;
          head_valid_q[c] <= 1'b1;
          head_q[c] <= load_entry;
          head_xready_q[c] <= filled_i[load_entry.slot] ||
              (fill_valid_i && (fill_slot_i == load_entry.slot));
        end else if (head_pop_i && (head_pop_ctx_i == CtxW'(c))) begin
          head_valid_q[c]  <= 1'b0;
          head_xready_q[c] <= 1'b0;
        end else if (fill_valid_i && (fill_slot_i == head_q[c].slot)) begin
          head_xready_q[c] <= 1'b1;
        end

        // x block of the head
        if (head_pop_i && (head_pop_ctx_i == CtxW'(c))) begin
          head_xhave_q[c] <= 1'b0;
        end else if (xwr_valid_q && (xwr_ctx_q == CtxW'(c))) begin
          head_xhave_q[c] <= 1'b1;
        end
        if (xreq_load && xwant_grant[c]) begin
          head_xpend_q[c] <= 1'b1;
        end else if (xwr_valid_q && (xwr_ctx_q == CtxW'(c))) begin
          head_xpend_q[c] <= 1'b0;
        end
      end
    end
  end

  always_comb begin
    for (int c = 0; c < NumCtx; c++) begin
      free_o[c] = (LookW + 1)'(Look) - resv_q[c];
      head_ready_o[c] = head_valid_q[c] && head_xhave_q[c];
      head_off_o[c] = head_q[c].off;
      head_edge_o[c] = head_q[c].edge_block;
    end
  end

  // x reads of the heads. The x block is copied into the head buffer as soon as the line is
  // filled, so a gather bank collision delays the copy and not the pick.
  always_comb begin
    for (int c = 0; c < NumCtx; c++) begin
      xwant[c] = head_valid_q[c] && head_xready_q[c] && !head_xhave_q[c] && !head_xpend_q[c];
    end
  end

  irz_rr_arb #(
      .N(NumCtx)
  ) u_xread_arb (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .req_i      (xwant),
      .grant_o    (xwant_grant),
      .grant_idx_o(xwant_ctx),
      .advance_i  (xreq_load)
  );

  assign xreq_load = (|xwant) && (!xreq_valid_q || xrd_grant_i) && !clear_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      xreq_valid_q <= 1'b0;
      xreq_ctx_q <= '0;
      xreq_slot_q <= '0;
      xreq_off_q <= '0;
      xwr_valid_q <= 1'b0;
      xwr_ctx_q <= '0;
    end else if (clear_i) begin
      xreq_valid_q <= 1'b0;
      xwr_valid_q  <= 1'b0;
    end else begin
      if (xreq_load) begin
        xreq_valid_q <= 1'b1;
        xreq_ctx_q   <= xwant_ctx;
        xreq_slot_q  <= head_q[xwant_ctx].slot;
        xreq_off_q   <= head_q[xwant_ctx].off;
      end else if (xrd_grant_i) begin
        xreq_valid_q <= 1'b0;
      end
      xwr_valid_q <= xreq_valid_q && xrd_grant_i;
      xwr_ctx_q   <= xreq_ctx_q;
    end
  end

  assign xrd_valid_o = xreq_valid_q && !clear_i;
  assign xrd_slot_o  = xreq_slot_q;
  assign xrd_off_o   = xreq_off_q;

  irz_ram_1r1w #(
      .Width(2 * 128),
      .Depth(NumCtx)
  ) u_xbuf (
      .clk_i  (clk_i),
      .we_i   (xwr_valid_q),
      .waddr_i(xwr_ctx_q),
      .wdata_i(xrd_data_i),
      .re_i   (xbuf_read_i),
      .raddr_i(xbuf_ctx_i),
      .rdata_o(xbuf_data_o)
  );

  assign busy_o = beat_valid || l1_valid_q || load_valid_q || (|loading_q) || (|head_valid_q) ||
      (|refill_req) || xreq_valid_q || xwr_valid_q;

`ifndef SYNTHESIS
  property p_look_hold;
    @(posedge clk_i) disable iff (!rst_ni || clear_i)
    look_valid_o && !look_grant_i |=> look_valid_o && $stable(
        look_line_o
    );
  endproperty
  assert property (p_look_hold);

  property p_xread_filled_head;
    @(posedge clk_i) disable iff (!rst_ni || clear_i)
    xrd_valid_o |-> head_valid_q[xreq_ctx_q] && head_xready_q[xreq_ctx_q] &&
        head_xpend_q[xreq_ctx_q] && (head_q[xreq_ctx_q].slot == xreq_slot_q);
  endproperty
  assert property (p_xread_filled_head);

  property p_xread_hold;
    @(posedge clk_i) disable iff (!rst_ni || clear_i)
    xrd_valid_o && !xrd_grant_i |=> xrd_valid_o && $stable(
        xrd_slot_o
    ) && $stable(
        xrd_off_o
    );
  endproperty
  assert property (p_xread_hold);

  property p_pop_only_ready_head;
    @(posedge clk_i) disable iff (!rst_ni || clear_i) head_pop_i |-> head_ready_o[head_pop_ctx_i];
  endproperty
  assert property (p_pop_only_ready_head);

  property p_pos_in_beat;
    @(posedge clk_i) disable iff (!rst_ni || clear_i)
    beat_valid |-> (pos >= beat.first_pos) && (pos <= beat.last_pos);
  endproperty
  assert property (p_pos_in_beat);

  property p_beat_reserved;
    @(posedge clk_i) disable iff (!rst_ni || clear_i) beat_valid_i |-> beat_ready_o;
  endproperty
  assert property (p_beat_reserved);

  property p_beat_resv_bound;
    @(posedge clk_i) disable iff (!rst_ni) beat_resv_q <= BeatCountW'(BeatDepth);
  endproperty
  assert property (p_beat_resv_bound);

  property p_beat_resv_room;
    @(posedge clk_i) disable iff (!rst_ni || clear_i)
    beat_reserve_valid_i |-> beat_resv_q <= BeatCountW'(BeatDepth - MaxBurstBeats);
  endproperty
  assert property (p_beat_resv_room);

  for (genvar c = 0; c < NumCtx; c++) begin : gen_ctx_checks
    property p_resv_bound;
      @(posedge clk_i) disable iff (!rst_ni) resv_q[c] <= (LookW + 1)'(Look);
    endproperty
    assert property (p_resv_bound);

    property p_count_within_resv;
      @(posedge clk_i) disable iff (!rst_ni) count_q[c] <= resv_q[c];
    endproperty
    assert property (p_count_within_resv);
  end
`endif

endmodule
