module irz_gemm_merge_core #(
    localparam int unsigned Rows = 2 ** irz_pkg::BlkRowTagW,
    localparam int unsigned EntryAddrW = $clog2(irz_pkg::MergeEntries),
    localparam int unsigned EntryCountW = EntryAddrW + 1,
    localparam int unsigned BufAddrW = EntryAddrW + 1
) (
    input logic clk_i,
    input logic rst_ni,
    input logic flush_i,
    input logic wr_valid_i,
    input logic [BufAddrW-1:0] wr_addr_i,
    input logic [irz_pkg::BlkDimW-1:0] wr_k_i,
    input logic [irz_pkg::BlkIdxW-1:0] wr_pos_i,
    input logic [irz_pkg::BlkIdxW-1:0] wr_b_first_i,
    input logic [irz_pkg::BlkIdxW-1:0] wr_b_count_i,
    input logic [1:0] full_i,
    input irz_pkg::irz_gemm_plan_t start_rec_i[2],
    input logic [1:0][Rows-1:0][EntryCountW-1:0] row_end_i,
    output logic [1:0] release_o,
    input logic fill_active_i,
    input logic fill_half_i,
    input logic fill_seen_i,
    input logic [irz_pkg::BlkRowTagW-1:0] fill_row_i,
    input logic byp_valid_i,
    output logic byp_ready_o,
    input irz_pkg::irz_gemm_plan_t byp_i,
    output logic grp_valid_o,
    input logic grp_ready_i,
    output irz_pkg::irz_gemm_plan_t grp_o,
    output logic grp_first_o,
    output logic grp_last_o,
    output logic idle_o
);

  import irz_pkg::*;

  localparam int unsigned RowW = BlkRowTagW;
  localparam int unsigned BufEntries = 2 * MergeEntries;
  localparam int unsigned KeyRamW = 64;
  localparam int unsigned PayloadRamW = 128;
  localparam int unsigned SplitSize = GroupSlots;
  localparam int unsigned SplitW = $clog2(SplitSize);
  localparam int unsigned OutDepth = 4;
  localparam int unsigned GroupDepth = 4;
  localparam int unsigned OutCountW = $clog2(OutDepth + 1);
  localparam int unsigned Level1 = Rows / 4;
  localparam int unsigned Level2 = Rows / 16;

  typedef struct packed {
    logic [KeyRamW-BlkDimW-1:0] pad;
    logic [BlkDimW-1:0]         k;
  } key_word_t;

  typedef struct packed {
    logic [PayloadRamW-3*BlkIdxW-1:0] pad;
    logic [BlkIdxW-1:0]               pos;
    logic [BlkIdxW-1:0]               b_first;
    logic [BlkIdxW-1:0]               b_count;
  } payload_word_t;

  typedef struct packed {
    logic [BlkDimW-1:0]    k;
    logic [EntryAddrW-1:0] addr;
  } head_t;

  typedef struct packed {
    logic               valid;
    logic [BlkDimW-1:0] k;
  } cand_t;

  typedef enum logic [1:0] {
    GroupMembers,
    GroupOpen,
    GroupClose
  } group_kind_e;

  typedef struct packed {
    group_kind_e                     kind;
    logic                            half;
    logic [BlkDimW-1:0]              k;
    logic [Rows-1:0]                 mask;
    logic [Rows-1:0][EntryAddrW-1:0] addr;
  } group_t;

  typedef struct packed {
    irz_gemm_plan_t rec;
    logic           first;
    logic           last;
  } out_t;

  typedef enum logic {
    TreeIdle,
    TreeMerge
  } tree_state_e;

  function automatic cand_t min_cand(cand_t a, cand_t b);
    if (!b.valid) return a;
    if (!a.valid) return b;
    return (b.k < a.k) ? b : a;
  endfunction

  tree_state_e                                               state_q;
  logic                                                      half_q;
  logic          [                     1:0]                  taken_half_q;
  logic                                                      open_ready;
  logic                                                      next_ready;
  logic                                                      open_window;
  logic                                                      close_window;
  logic                                                      window_done;

  // row queues
  head_t         [                Rows-1:0]                  head_q;
  head_t         [                Rows-1:0]                  next_q;
  head_t                                                     fill_entry;
  logic          [                Rows-1:0]                  head_valid_q;
  logic          [                Rows-1:0]                  next_valid_q;
  logic          [                Rows-1:0]                  ahead_q;
  logic          [                Rows-1:0]                  row_half_q;
  logic          [                Rows-1:0][EntryCountW-1:0] rd_ptr_q;
  logic          [                Rows-1:0][EntryCountW-1:0] end_ptr_q;
  logic          [                Rows-1:0]                  more;
  logic          [                Rows-1:0]                  filling;
  logic          [                Rows-1:0]                  urgent;
  logic          [                Rows-1:0]                  topup;
  logic          [                Rows-1:0]                  exhausted;
  logic          [                Rows-1:0]                  settled;
  logic          [                Rows-1:0]                  current;
  logic          [                Rows-1:0]                  ahead_load;
  logic          [                Rows-1:0]                  row_ready;
  logic                                                      refill;
  logic          [                RowW-1:0]                  refill_row;
  logic                                                      fill_valid_q;
  logic          [                RowW-1:0]                  fill_row_q;
  logic          [          EntryAddrW-1:0]                  fill_addr_q;
  payload_word_t                                             payload_wdata;
  /* verilator lint_off UNUSEDSIGNAL */
  key_word_t                                                 key_rdata;
  payload_word_t                                             payload_rdata;
  logic          [$clog2(GroupDepth+1)-1:0]                  group_fill;
  /* verilator lint_on UNUSEDSIGNAL */

  // selection pipeline
  logic                                                      sel_start;
  logic                                                      s1_valid_q;
  cand_t         [                Rows-1:0]                  head_cand;
  cand_t         [              Level1-1:0]                  s1_q;
  logic                                                      s2_valid_q;
  cand_t         [              Level2-1:0]                  s2_q;
  cand_t                                                     s3_min;
  logic          [                Rows-1:0]                  pop_mask;

  // group queue and emitter
  logic                                                      grpq_push;
  logic                                                      grpq_ready;
  group_t                                                    grpq_in;
  logic                                                      grpq_valid;
  group_t                                                    grpq_head;
  logic                                                      grpq_pop;
  logic          [                Rows-1:0]                  taken_q;
  logic          [                Rows-1:0]                  remaining;
  logic          [                Rows-1:0]                  pick_onehot;
  logic          [                RowW-1:0]                  pick_row;
  logic          [              SplitW-1:0]                  split_count_q;
  logic                                                      emit;
  logic                                                      emit_last;
  logic                                                      marker;
  logic                                                      marker_push;
  logic                                                      pl_valid_q;
  logic          [                RowW-1:0]                  pl_row_q;
  logic          [             BlkDimW-1:0]                  pl_k_q;
  logic                                                      pl_first_q;
  logic                                                      pl_last_q;

  // output fifo
  logic                                                      out_push;
  logic                                                      out_ready;
  out_t                                                      out_in;
  out_t                                                      out_head;
  logic          [           OutCountW-1:0]                  out_count;
  logic                                                      out_room;

  // entry buffer, two windows of MergeEntries
  irz_ram_1r1w #(
      .Width(KeyRamW),
      .Depth(BufEntries)
  ) u_key_ram (
      .clk_i  (clk_i),
      .we_i   (wr_valid_i),
      .waddr_i(wr_addr_i),
      .wdata_i(key_word_t'{pad: '0, k: wr_k_i}),
      .re_i   (refill),
      .raddr_i({row_half_q[refill_row], rd_ptr_q[refill_row][EntryAddrW-1:0]}),
      .rdata_o(key_rdata)
  );

  assign payload_wdata = '{
          pad: '0,
          pos: wr_pos_i,
          b_first: wr_b_first_i,
          b_count: wr_b_count_i
      };

  irz_ram_1r1w #(
      .Width(PayloadRamW),
      .Depth(BufEntries)
  ) u_payload_ram (
      .clk_i  (clk_i),
      .we_i   (wr_valid_i),
      .waddr_i(wr_addr_i),
      .wdata_i(payload_wdata),
      .re_i   (emit),
      .raddr_i({grpq_head.half, grpq_head.addr[pick_row]}),
      .rdata_o(payload_rdata)
  );

  // window sequencing
  assign open_ready = full_i[half_q] && !taken_half_q[half_q];
  assign next_ready = full_i[!half_q] && !taken_half_q[!half_q];
  assign window_done = (state_q == TreeMerge) && (&(ahead_q | exhausted)) && !s1_valid_q &&
      !s2_valid_q;
  assign open_window = (state_q == TreeIdle) && open_ready && grpq_ready && !flush_i;
  assign close_window = window_done && grpq_ready && !flush_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q <= TreeIdle;
      half_q  <= 1'b0;
    end else if (flush_i) begin
      state_q <= TreeIdle;
      half_q  <= 1'b0;
    end else if (open_window) begin
      state_q <= TreeMerge;
    end else if (close_window) begin
      state_q <= TreeIdle;
      half_q  <= !half_q;
    end
  end

  // row status, ahead rows hold the next window
  always_comb begin
    for (int r = 0; r < Rows; r++) begin
      more[r] = (rd_ptr_q[r] != end_ptr_q[r]);
      filling[r] = fill_valid_q && (fill_row_q == RowW'(r));
      urgent[r] = more[r] && !head_valid_q[r] && !filling[r];
      topup[r] = more[r] && (head_valid_q[r] ^ filling[r]) && !next_valid_q[r];
      exhausted[r] = !ahead_q[r] && !more[r] && !head_valid_q[r] && !filling[r];
      settled[r] = ahead_q[r] || head_valid_q[r] || exhausted[r];
      current[r] = head_valid_q[r] && !ahead_q[r];
      row_ready[r] = next_ready || (fill_active_i && (fill_half_i != half_q) && fill_seen_i &&
          (RowW'(r) < fill_row_i));
      ahead_load[r] = (state_q == TreeMerge) && exhausted[r] && row_ready[r] && !flush_i;
    end
  end

  // refill pick, empty rows of the current window first
  always_comb begin
    refill_row = '0;
    for (int r = Rows - 1; r >= 0; r--) begin
      if (topup[r] && ahead_q[r]) begin
        refill_row = RowW'(r);
      end
    end
    for (int r = Rows - 1; r >= 0; r--) begin
      if (urgent[r] && ahead_q[r]) begin
        refill_row = RowW'(r);
      end
    end
    for (int r = Rows - 1; r >= 0; r--) begin
      if (topup[r] && !ahead_q[r]) begin
        refill_row = RowW'(r);
      end
    end
    for (int r = Rows - 1; r >= 0; r--) begin
      if (urgent[r] && !ahead_q[r]) begin
        refill_row = RowW'(r);
      end
    end
  end

  assign refill = ((urgent | topup) != '0) && !flush_i;
  assign fill_entry = '{k: key_rdata.k, addr: fill_addr_q};

  always_ff @(posedge clk_i) begin
    if (refill) begin
      fill_row_q  <= refill_row;
      fill_addr_q <= rd_ptr_q[refill_row][EntryAddrW-1:0];
    end
  end

  // min tree, two levels per stage
  assign sel_start = (state_q == TreeMerge) && !s1_valid_q && !s2_valid_q && (&settled) &&
      (current != '0) && grpq_ready;

  always_comb begin
    for (int r = 0; r < Rows; r++) begin
      head_cand[r].valid = current[r];
      head_cand[r].k = head_q[r].k;
    end
  end

  always_ff @(posedge clk_i) begin
    for (int g = 0; g < Level1; g++) begin
      s1_q[g] <= min_cand(min_cand(head_cand[4*g], head_cand[4*g+1]),
                          min_cand(head_cand[4*g+2], head_cand[4*g+3]));
    end
    for (int g = 0; g < Level2; g++) begin
      s2_q[g] <= min_cand(min_cand(s1_q[4*g], s1_q[4*g+1]), min_cand(s1_q[4*g+2], s1_q[4*g+3]));
    end
  end

  // last fold and member mask
  always_comb begin
    s3_min = min_cand(s2_q[0], s2_q[1]);
    for (int r = 0; r < Rows; r++) begin
      pop_mask[r] = s2_valid_q && s3_min.valid && current[r] && (head_q[r].k == s3_min.k);
    end
  end

  // row queue update
  always_ff @(posedge clk_i) begin
    for (int r = 0; r < Rows; r++) begin
      if (pop_mask[r]) begin
        head_q[r] <= filling[r] && !next_valid_q[r] ? fill_entry : next_q[r];
        next_q[r] <= fill_entry;
      end else if (filling[r]) begin
        if (head_valid_q[r]) begin
          next_q[r] <= fill_entry;
        end else begin
          head_q[r] <= fill_entry;
        end
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      head_valid_q <= '0;
      next_valid_q <= '0;
      fill_valid_q <= 1'b0;
      s1_valid_q   <= 1'b0;
      s2_valid_q   <= 1'b0;
    end else if (flush_i) begin
      head_valid_q <= '0;
      next_valid_q <= '0;
      fill_valid_q <= 1'b0;
      s1_valid_q   <= 1'b0;
      s2_valid_q   <= 1'b0;
    end else begin
      fill_valid_q <= refill;
      s1_valid_q   <= sel_start;
      s2_valid_q   <= s1_valid_q;
      for (int r = 0; r < Rows; r++) begin
        if (pop_mask[r]) begin
          head_valid_q[r] <= next_valid_q[r] || filling[r];
          next_valid_q[r] <= next_valid_q[r] && filling[r];
        end else if (filling[r]) begin
          head_valid_q[r] <= 1'b1;
          next_valid_q[r] <= head_valid_q[r];
        end
      end
    end
  end

  // read pointers
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rd_ptr_q   <= '0;
      end_ptr_q  <= '0;
      row_half_q <= '0;
      ahead_q    <= '0;
    end else if (flush_i) begin
      rd_ptr_q   <= '0;
      end_ptr_q  <= '0;
      row_half_q <= '0;
      ahead_q    <= '0;
    end else begin
      for (int r = 0; r < Rows; r++) begin
        if (open_window && !ahead_q[r]) begin
          rd_ptr_q[r]   <= (r == 0) ? '0 : row_end_i[half_q][r-1];
          end_ptr_q[r]  <= row_end_i[half_q][r];
          row_half_q[r] <= half_q;
        end else if (ahead_load[r]) begin
          rd_ptr_q[r]   <= (r == 0) ? '0 : row_end_i[!half_q][r-1];
          end_ptr_q[r]  <= row_end_i[!half_q][r];
          row_half_q[r] <= !half_q;
        end else if (refill && (refill_row == RowW'(r))) begin
          rd_ptr_q[r] <= rd_ptr_q[r] + 1'b1;
        end
      end
      if (open_window) begin
        ahead_q <= '0;
      end else begin
        ahead_q <= ahead_q | ahead_load;
      end
    end
  end

  // group queue, with window open and close markers in order
  always_comb begin
    grpq_push = 1'b0;
    grpq_in.kind = GroupMembers;
    grpq_in.half = half_q;
    grpq_in.k = s3_min.k;
    grpq_in.mask = pop_mask;
    for (int r = 0; r < Rows; r++) begin
      grpq_in.addr[r] = head_q[r].addr;
    end
    if (s2_valid_q) begin
      grpq_push = 1'b1;
    end else if (open_window) begin
      grpq_push = 1'b1;
      grpq_in.kind = GroupOpen;
    end else if (close_window) begin
      grpq_push = 1'b1;
      grpq_in.kind = GroupClose;
    end
  end

  irz_fifo #(
      .T    (group_t),
      .Depth(GroupDepth)
  ) u_group_fifo (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (flush_i),
      .in_valid_i (grpq_push),
      .in_ready_o (grpq_ready),
      .in_data_i  (grpq_in),
      .out_valid_o(grpq_valid),
      .out_ready_i(grpq_pop),
      .out_data_o (grpq_head),
      .count_o    (group_fill)
  );

  // member emit, lowest row first
  assign marker = grpq_valid && (grpq_head.kind != GroupMembers);
  assign remaining = (grpq_valid && !marker) ? (grpq_head.mask & ~taken_q) : '0;
  assign pick_onehot = remaining & (~remaining + 1'b1);

  always_comb begin
    pick_row = '0;
    for (int r = 0; r < Rows; r++) begin
      if (pick_onehot[r]) begin
        pick_row = RowW'(r);
      end
    end
  end

  assign out_room = (out_count + OutCountW'(pl_valid_q)) < OutCountW'(OutDepth);
  assign emit = (remaining != '0) && out_room;
  assign emit_last = (remaining == pick_onehot);
  assign marker_push = marker && !pl_valid_q && out_ready && !flush_i;
  assign grpq_pop = (emit && emit_last) || marker_push;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      taken_q       <= '0;
      split_count_q <= '0;
      pl_valid_q    <= 1'b0;
    end else if (flush_i) begin
      taken_q       <= '0;
      split_count_q <= '0;
      pl_valid_q    <= 1'b0;
    end else begin
      pl_valid_q <= emit;
      if (emit) begin
        taken_q <= emit_last ? '0 : (taken_q | pick_onehot);
        split_count_q <= (emit_last || (split_count_q == SplitW'(SplitSize - 1))) ? '0 :
            split_count_q + 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (emit) begin
      pl_row_q   <= pick_row;
      pl_k_q     <= grpq_head.k;
      pl_first_q <= (split_count_q == '0);
      pl_last_q  <= emit_last || (split_count_q == SplitW'(SplitSize - 1));
    end
  end

  // halves in use from window open to the close marker
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      taken_half_q <= '0;
    end else if (flush_i) begin
      taken_half_q <= '0;
    end else begin
      for (int h = 0; h < 2; h++) begin
        if (open_window && (half_q == h[0])) begin
          taken_half_q[h] <= 1'b1;
        end else if (release_o[h]) begin
          taken_half_q[h] <= 1'b0;
        end
      end
    end
  end

  always_comb begin
    release_o = '0;
    release_o[grpq_head.half] = marker_push && (grpq_head.kind == GroupClose);
  end

  assign byp_ready_o = (state_q == TreeIdle) && (taken_half_q == '0) && !grpq_valid &&
      !pl_valid_q && out_ready;

  // output record
  always_comb begin
    out_in   = '0;
    out_push = 1'b0;
    if (pl_valid_q) begin
      out_push = 1'b1;
      out_in.rec.kind = PlanEntry;
      out_in.rec.row = pl_row_q;
      out_in.rec.k = pl_k_q;
      out_in.rec.pos = payload_rdata.pos;
      out_in.rec.b_first = payload_rdata.b_first;
      out_in.rec.b_count = payload_rdata.b_count;
      out_in.first = pl_first_q;
      out_in.last = pl_last_q;
    end else if (marker_push && (grpq_head.kind == GroupOpen)) begin
      out_push   = 1'b1;
      out_in.rec = start_rec_i[grpq_head.half];
    end else if (marker_push) begin
      out_push = 1'b1;
      out_in.rec.kind = PlanWinEnd;
    end else if (byp_valid_i && byp_ready_o) begin
      out_push = 1'b1;
      out_in.rec = byp_i;
      out_in.first = 1'b1;
      out_in.last = 1'b1;
    end
  end

  irz_fifo #(
      .T    (out_t),
      .Depth(OutDepth)
  ) u_out_fifo (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (flush_i),
      .in_valid_i (out_push),
      .in_ready_o (out_ready),
      .in_data_i  (out_in),
      .out_valid_o(grp_valid_o),
      .out_ready_i(grp_ready_i),
      .out_data_o (out_head),
      .count_o    (out_count)
  );

  assign grp_o = out_head.rec;
  assign grp_first_o = out_head.first;
  assign grp_last_o = out_head.last;
  assign idle_o = (state_q == TreeIdle) && (taken_half_q == '0) && !grpq_valid && !pl_valid_q &&
      !grp_valid_o;

`ifndef SYNTHESIS
  property p_next_implies_head;
    @(posedge clk_i) disable iff (!rst_ni) (next_valid_q & ~head_valid_q) == '0;
  endproperty
  assert property (p_next_implies_head);

  property p_group_push_room;
    @(posedge clk_i) disable iff (!rst_ni) s2_valid_q && !flush_i |-> grpq_ready;
  endproperty
  assert property (p_group_push_room);

  property p_member_push_room;
    @(posedge clk_i) disable iff (!rst_ni) pl_valid_q && !flush_i |-> out_ready;
  endproperty
  assert property (p_member_push_room);

  property p_bypass_only_when_free;
    @(posedge clk_i) disable iff (!rst_ni) byp_valid_i |-> !full_i[half_q];
  endproperty
  assert property (p_bypass_only_when_free);

  property p_ahead_not_selected;
    @(posedge clk_i) disable iff (!rst_ni) (pop_mask & ahead_q) == '0;
  endproperty
  assert property (p_ahead_not_selected);

  property p_release_taken;
    @(posedge clk_i) disable iff (!rst_ni) (release_o & ~taken_half_q) == '0;
  endproperty
  assert property (p_release_taken);

  property p_ahead_needs_next;
    @(posedge clk_i) disable iff (!rst_ni)
        (ahead_q != '0) |-> (state_q == TreeMerge) || open_ready ||
        (fill_active_i && (fill_half_i == half_q));
  endproperty
  assert property (p_ahead_needs_next);

  property p_group_nonempty;
    @(posedge clk_i) disable iff (!rst_ni) s2_valid_q |-> pop_mask != '0;
  endproperty
  assert property (p_group_nonempty);

  property p_grp_hold;
    @(posedge clk_i) disable iff (!rst_ni || flush_i)
        grp_valid_o && !grp_ready_i |=> grp_valid_o && $stable(
        out_head
    );
  endproperty
  assert property (p_grp_hold);
`endif

endmodule
