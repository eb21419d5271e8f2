module irz_bcache_tags #(
    parameter  irz_pkg::irz_cfg_t Cfg    = irz_pkg::IrzDefaultCfg,
    localparam int unsigned       SlotW  = $clog2(Cfg.BcacheLines),
    localparam int unsigned       AheadW = $clog2(Cfg.Lookahead)
) (
    input logic clk_i,
    input logic rst_ni,
    input logic clear_i,
    // lines to check
    input logic look_valid_i,
    output logic look_ready_o,
    input irz_bcache_pkg::irz_bcache_look_t look_i,
    // lookahead keys, oldest at key_head_i
    input logic [Cfg.Lookahead-1:0] key_valid_i,
    input logic [irz_bcache_pkg::KeyW-1:0] keys_i[Cfg.Lookahead],
    input logic [AheadW-1:0] key_head_i,
    // pinned lines, in check order
    output logic pin_valid_o,
    input logic pin_ready_i,
    output logic [SlotW-1:0] pin_slot_o,
    // fill requests on channel line[1:0]
    output logic [3:0] fill_valid_o,
    input logic [3:0] fill_ready_i,
    output logic [SlotW-1:0] fill_slot_o,
    output logic [irz_bcache_pkg::LineAddrW-1:0] fill_line_o,
    output logic [1:0] fill_first_beat_o,
    output logic [1:0] fill_last_beat_o,
    // delivery and fill completion
    input logic unpin_valid_i,
    input logic [SlotW-1:0] unpin_slot_i,
    input logic [3:0] done_valid_i,
    input logic [SlotW-1:0] done_slot_i[4],
    output logic [Cfg.BcacheLines-1:0] filled_o,
    output logic busy_o
);

  import irz_pkg::*;
  import irz_bcache_pkg::*;

  localparam int unsigned Lines = Cfg.BcacheLines;
  localparam int unsigned Ways = Cfg.BcacheWays;
  localparam int unsigned WayW = $clog2(Ways);
  localparam int unsigned Sets = Lines / Ways;
  localparam int unsigned SetW = $clog2(Sets);
  localparam int unsigned TagW = RelLineW - SetW;
  localparam int unsigned Ahead = Cfg.Lookahead;
  localparam int unsigned DistW = AheadW + 1;
  localparam logic [DistW-1:0] NoUse = DistW'(Ahead);
  localparam logic [PinW-1:0] PinMax = '1;
  localparam int unsigned PinnedW = $clog2(Lines + 1);
  // cap on pinned lines, so that some ways of a set stay free for the next-use choice
  localparam int unsigned MaxPinned = Lines / 4;

  if (2 ** SetW != Sets || 2 ** WayW != Ways || Sets < 4) begin : gen_geometry_check
    $error("irz_bcache_tags: BcacheLines and BcacheWays must be powers of two with 4 or more sets");
  end
  if (2 ** AheadW != Ahead) begin : gen_ahead_check
    $error("irz_bcache_tags: Lookahead must be a power of two");
  end

  // directory
  logic             [  Lines-1:0]           valid_q;
  logic             [  Lines-1:0]           filled_q;
  logic             [   PinW-1:0]           pins_q         [Lines];
  logic             [   Ways-1:0][Ways-1:0] older_q        [ Sets];
  logic             [PinnedW-1:0]           pinned_count_q;

  // read stage
  logic                                     a_valid_q;
  irz_bcache_look_t                         a_look_q;
  logic             [   Ways-1:0]           a_way_valid_q;
  logic             [   TagW-1:0]           a_way_tag      [ Ways];
  logic             [   KeyW-1:0]           a_way_key      [ Ways];
  logic             [   Ways-1:0]           a_hit;
  logic             [   Ways-1:0][Ways-1:0] a_older_q;

  // decision stage
  logic                                     b_valid_q;
  irz_bcache_look_t                         b_look_q;
  logic             [   Ways-1:0]           b_hit_q;
  logic             [   Ways-1:0]           b_way_valid_q;
  logic             [  DistW-1:0]           b_dist_q       [ Ways];
  logic             [   Ways-1:0][Ways-1:0] b_older_q;

  logic             [   SetW-1:0]           look_set;
  logic             [   TagW-1:0]           a_tag;
  logic                                     hazard;
  logic                                     a_move;
  logic                                     b_commit;
  logic             [   SetW-1:0]           b_set;
  logic             [   TagW-1:0]           b_tag;
  logic             [   Ways-1:0]           b_pinned;
  logic             [   Ways-1:0]           b_full;
  logic                                     b_hit;
  logic             [   WayW-1:0]           hit_way;
  logic                                     victim_found;
  logic             [   WayW-1:0]           victim_way;
  logic             [   WayW-1:0]           use_way;
  logic             [  SlotW-1:0]           use_slot;
  logic                                     use_new_pin;
  logic             [        1:0]           channel;
  logic                                     can_commit;
  logic                                     commit_miss;
  logic             [  DistW-1:0]           next_use       [ Ways];
  logic                                     pinned_up;
  logic                                     pinned_down;
  logic             [  Lines-1:0]           pin_inc;
  logic             [  Lines-1:0]           pin_dec;

  assign look_set = look_i.rel[SetW-1:0];
  assign a_tag = a_look_q.rel[SetW+:TagW];
  assign b_set = b_look_q.rel[SetW-1:0];
  assign b_tag = b_look_q.rel[SetW+:TagW];

  // a line waits while an older check of its set has not committed
  assign hazard = (a_valid_q && (a_look_q.rel[SetW-1:0] == look_set)) ||
      (b_valid_q && (b_set == look_set));

  assign a_move = !a_valid_q || !b_valid_q || b_commit;
  assign look_ready_o = a_move && !hazard && !clear_i;

  // read stage
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      a_valid_q <= 1'b0;
    end else if (clear_i) begin
      a_valid_q <= 1'b0;
    end else if (a_move) begin
      a_valid_q <= look_valid_i && look_ready_o;
    end
  end

  always_ff @(posedge clk_i) begin
    if (look_valid_i && look_ready_o) begin
      a_look_q  <= look_i;
      a_older_q <= older_q[look_set];
      for (int w = 0; w < Ways; w++) begin
        a_way_valid_q[w] <= valid_q[{look_set, WayW'(w)}];
      end
    end
  end

  // tags and keys, one ram per way, read for the whole set
  for (genvar w = 0; w < Ways; w++) begin : gen_way
    logic way_write;

    assign way_write = b_commit && (use_way == WayW'(w));

    // a hit rewrites the tag it matched, so tag and key share one write
    irz_ram_1r1w #(
        .Width(TagW + KeyW),
        .Depth(Sets)
    ) u_ram (
        .clk_i  (clk_i),
        .we_i   (way_write),
        .waddr_i(b_set),
        .wdata_i({b_tag, b_look_q.key}),
        .re_i   (look_valid_i && look_ready_o),
        .raddr_i(look_set),
        .rdata_o({a_way_tag[w], a_way_key[w]})
    );

    assign a_hit[w] = a_way_valid_q[w] && (a_way_tag[w] == a_tag);
  end

  // next use of each way, as a distance from the lookahead head
  always_comb begin
    for (int w = 0; w < Ways; w++) begin
      logic [Ahead-1:0] match;
      logic [Ahead-1:0] rotated;
      for (int q = 0; q < Ahead; q++) begin
        match[q] = key_valid_i[q] && (keys_i[q] == a_way_key[w]);
      end
      for (int i = 0; i < Ahead; i++) begin
        rotated[i] = match[AheadW'(key_head_i+AheadW'(i))];
      end
      next_use[w] = NoUse;
      for (int i = Ahead - 1; i >= 0; i--) begin
        if (rotated[i]) begin
          next_use[w] = DistW'(i);
        end
      end
    end
  end

  // decision stage
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      b_valid_q <= 1'b0;
    end else if (clear_i) begin
      b_valid_q <= 1'b0;
    end else if (!b_valid_q || b_commit) begin
      b_valid_q <= a_valid_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (a_valid_q && (!b_valid_q || b_commit)) begin
      b_look_q <= a_look_q;
      b_hit_q <= a_hit;
      b_way_valid_q <= a_way_valid_q;
      b_older_q <= a_older_q;
      b_dist_q <= next_use;
    end
  end

  // victim is a free way, else the unpinned way used furthest ahead, the least recent on a tie
  always_comb begin
    logic [Ways-1:0] candidate;
    logic [Ways-1:0] furthest;
    logic [Ways-1:0] free_way;
    hit_way = '0;
    victim_way = '0;
    victim_found = 1'b0;
    for (int w = 0; w < Ways; w++) begin
      b_pinned[w] = (pins_q[{b_set, WayW'(w)}] != '0);
      b_full[w] = (pins_q[{b_set, WayW'(w)}] == PinMax);
      free_way[w] = !b_way_valid_q[w];
      candidate[w] = b_way_valid_q[w] && !b_pinned[w];
      if (b_hit_q[w]) begin
        hit_way = WayW'(w);
      end
    end
    for (int w = 0; w < Ways; w++) begin
      furthest[w] = candidate[w];
      for (int v = 0; v < Ways; v++) begin
        if (candidate[v] && (b_dist_q[v] > b_dist_q[w])) begin
          furthest[w] = 1'b0;
        end
      end
    end
    for (int w = Ways - 1; w >= 0; w--) begin
      logic oldest;
      oldest = furthest[w];
      for (int v = 0; v < Ways; v++) begin
        if ((v != w) && furthest[v] && !b_older_q[w][v]) begin
          oldest = 1'b0;
        end
      end
      if (oldest) begin
        victim_way   = WayW'(w);
        victim_found = 1'b1;
      end
    end
    if (|free_way) begin
      victim_found = 1'b1;
      for (int w = Ways - 1; w >= 0; w--) begin
        if (free_way[w]) begin
          victim_way = WayW'(w);
        end
      end
    end
  end

  assign b_hit = |b_hit_q;
  assign use_way = b_hit ? hit_way : victim_way;
  assign use_slot = {b_set, use_way};
  assign use_new_pin = !b_hit || !b_pinned[hit_way];
  assign channel = b_look_q.line[1:0];

  always_comb begin
    can_commit = pin_ready_i && (!use_new_pin || (pinned_count_q < PinnedW'(MaxPinned)));
    if (b_hit) begin
      can_commit = can_commit && !b_full[hit_way];
    end else begin
      can_commit = can_commit && victim_found && fill_ready_i[channel];
    end
  end

  assign b_commit = b_valid_q && can_commit && !clear_i;
  assign commit_miss = b_commit && !b_hit;

  assign pin_valid_o = b_commit;
  assign pin_slot_o = use_slot;

  assign fill_valid_o = commit_miss ? (4'b0001 << channel) : 4'b0000;
  assign fill_slot_o = use_slot;
  assign fill_line_o = b_look_q.line;
  assign fill_first_beat_o = b_look_q.first_beat;
  assign fill_last_beat_o = b_look_q.last_beat;

  // pin count steps
  assign pinned_up = b_commit && use_new_pin;
  assign pinned_down = unpin_valid_i && (pins_q[unpin_slot_i] == PinW'(1)) &&
      !(b_commit && (use_slot == unpin_slot_i));

  always_comb begin
    for (int l = 0; l < Lines; l++) begin
      pin_inc[l] = b_commit && (use_slot == SlotW'(l));
      pin_dec[l] = unpin_valid_i && (unpin_slot_i == SlotW'(l));
    end
  end

  // valid, filled and pins
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q <= '0;
      filled_q <= '0;
      pinned_count_q <= '0;
      for (int l = 0; l < Lines; l++) begin
        pins_q[l] <= '0;
      end
    end else if (clear_i) begin
      valid_q <= '0;
      filled_q <= '0;
      pinned_count_q <= '0;
      for (int l = 0; l < Lines; l++) begin
        pins_q[l] <= '0;
      end
    end else begin
      if (pinned_up && !pinned_down) begin
        pinned_count_q <= pinned_count_q + 1'b1;
      end else if (pinned_down && !pinned_up) begin
        pinned_count_q <= pinned_count_q - 1'b1;
      end
      for (int l = 0; l < Lines; l++) begin
        if (pin_inc[l] && !pin_dec[l]) begin
          pins_q[l] <= pins_q[l] + 1'b1;
        end else if (pin_dec[l] && !pin_inc[l]) begin
          pins_q[l] <= pins_q[l] - 1'b1;
        end
      end
      for (int c = 0; c < 4; c++) begin
        if (done_valid_i[c]) begin
          filled_q[done_slot_i[c]] <= 1'b1;
        end
      end
      if (commit_miss) begin
        valid_q[use_slot]  <= 1'b1;
        filled_q[use_slot] <= 1'b0;
      end
    end
  end

  // recency order, older_q[s][w][v] is set when way w was used before way v
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int s = 0; s < Sets; s++) begin
        for (int w = 0; w < Ways; w++) begin
          for (int v = 0; v < Ways; v++) begin
            older_q[s][w][v] <= (w < v);
          end
        end
      end
    end else if (b_commit) begin
      for (int v = 0; v < Ways; v++) begin
        older_q[b_set][use_way][v] <= 1'b0;
        if (WayW'(v) != use_way) begin
          older_q[b_set][v][use_way] <= 1'b1;
        end
      end
    end
  end

  assign filled_o = filled_q;
  assign busy_o   = a_valid_q || b_valid_q;

`ifndef SYNTHESIS
  property p_unpin_pinned;
    @(posedge clk_i) disable iff (!rst_ni || clear_i) unpin_valid_i |-> pins_q[unpin_slot_i] != '0;
  endproperty
  assert property (p_unpin_pinned);

  property p_unpin_filled;
    @(posedge clk_i) disable iff (!rst_ni || clear_i) unpin_valid_i |-> filled_q[unpin_slot_i];
  endproperty
  assert property (p_unpin_filled);

  property p_one_hit;
    @(posedge clk_i) disable iff (!rst_ni) b_valid_q |-> $onehot0(
        b_hit_q
    );
  endproperty
  assert property (p_one_hit);

  property p_victim_unpinned;
    @(posedge clk_i) disable iff (!rst_ni) commit_miss |-> pins_q[use_slot] == '0;
  endproperty
  assert property (p_victim_unpinned);

  for (genvar c = 0; c < 4; c++) begin : gen_done_check
    property p_done_unfilled;
      @(posedge clk_i) disable iff (!rst_ni || clear_i)
      done_valid_i[c] |-> valid_q[done_slot_i[c]] && !filled_q[done_slot_i[c]];
    endproperty
    assert property (p_done_unfilled);
  end

  property p_pinned_bound;
    @(posedge clk_i) disable iff (!rst_ni) pinned_count_q <= PinnedW'(MaxPinned);
  endproperty
  assert property (p_pinned_bound);

  property p_look_hold;
    @(posedge clk_i) disable iff (!rst_ni || clear_i)
    look_valid_i && !look_ready_o |=> look_valid_i && $stable(
        look_i
    );
  endproperty
  assert property (p_look_hold);
`endif

endmodule
