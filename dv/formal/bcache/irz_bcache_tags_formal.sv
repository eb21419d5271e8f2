module irz_bcache_tags_formal #(
    localparam int unsigned LineW = 4,
    localparam int unsigned QueueDepth = 4
) (
    input logic             clk_i,
    input logic             rst_ni,
    input logic             clear_i,
    input logic             look_valid_i,
    input logic [LineW-1:0] look_line_i,
    input logic [      1:0] look_key_i,
    input logic [      3:0] key_valid_i,
    input logic [      1:0] keys_i      [4],
    input logic [      1:0] key_head_i,
    input logic             pin_ready_i,
    input logic [      3:0] fill_ready_i,
    input logic [      3:0] done_i,
    input logic             deliver_i,
    input logic [      2:0] watch_slot_i
);

  import irz_pkg::*;
  import irz_bcache_pkg::*;

  // eight lines in four sets of two ways and twelve lines of b, so three lines meet in each set
  function automatic irz_cfg_t formal_cfg();
    irz_cfg_t cfg;
    cfg = IrzTestCfg;
    cfg.BcacheLines = 8;
    cfg.BcacheWays = 2;
    cfg.Lookahead = 4;
    return cfg;
  endfunction

  localparam irz_cfg_t Cfg = formal_cfg();
  localparam int unsigned Lines = Cfg.BcacheLines;
  localparam int unsigned SlotW = $clog2(Lines);
  localparam int unsigned NumLines = 12;
  localparam int unsigned CountW = $clog2(QueueDepth + 1);

  typedef logic [SlotW-1:0] slot_t;
  typedef logic [LineW-1:0] line_t;

  logic                                look_ready;
  irz_bcache_look_t                    look;
  logic             [             3:0] key_valid;
  logic             [        KeyW-1:0] keys      [4];
  logic                                pin_valid;
  slot_t                               pin_slot;
  logic             [             3:0] fill_valid;
  slot_t                               fill_slot;
  logic             [   LineAddrW-1:0] fill_line;
  logic             [             1:0] fill_first_beat;
  logic             [             1:0] fill_last_beat;
  logic                                unpin_valid;
  slot_t                               unpin_slot;
  logic             [             3:0] done_valid;
  slot_t                               done_slot [4];
  logic             [       Lines-1:0] filled;
  logic                                busy;
  logic             [             3:0] channel_busy_q;
  slot_t                               channel_slot_q [4];
  logic             [      CountW-1:0] queue_count_q;

  assign look = '{
          rel: RelLineW'(look_line_i),
          line: LineAddrW'(look_line_i),
          key: KeyW'(look_key_i),
          first_beat: 2'd0,
          last_beat: 2'd3
      };
  assign key_valid = key_valid_i;
  for (genvar q = 0; q < 4; q++) begin : gen_key
    assign keys[q] = KeyW'(keys_i[q]);
  end

  irz_bcache_tags #(
      .Cfg(Cfg)
  ) u_dut (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .clear_i          (clear_i),
      .look_valid_i     (look_valid_i),
      .look_ready_o     (look_ready),
      .look_i           (look),
      .key_valid_i      (key_valid),
      .keys_i           (keys),
      .key_head_i       (key_head_i),
      .pin_valid_o      (pin_valid),
      .pin_ready_i      (pin_ready_i && (queue_count_q != CountW'(QueueDepth))),
      .pin_slot_o       (pin_slot),
      .fill_valid_o     (fill_valid),
      .fill_ready_i     (fill_ready_i & ~channel_busy_q),
      .fill_slot_o      (fill_slot),
      .fill_line_o      (fill_line),
      .fill_first_beat_o(fill_first_beat),
      .fill_last_beat_o (fill_last_beat),
      .unpin_valid_i    (unpin_valid),
      .unpin_slot_i     (unpin_slot),
      .done_valid_i     (done_valid),
      .done_slot_i      (done_slot),
      .filled_o         (filled),
      .busy_o           (busy)
  );

  // fills, one per channel, completing at any time

  for (genvar c = 0; c < 4; c++) begin : gen_channel
    assign done_valid[c] = done_i[c] && channel_busy_q[c] && !clear_i;
    assign done_slot[c]  = channel_slot_q[c];

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        channel_busy_q[c] <= 1'b0;
        channel_slot_q[c] <= '0;
      end else if (clear_i) begin
        channel_busy_q[c] <= 1'b0;
      end else if (fill_valid[c]) begin
        channel_busy_q[c] <= 1'b1;
        channel_slot_q[c] <= fill_slot;
      end else if (done_valid[c]) begin
        channel_busy_q[c] <= 1'b0;
      end
    end
  end

  // pin queue and delivery: the head is used once its line is filled, and names the line its
  // check was made for
  slot_t              queue_slot_q  [QueueDepth];
  line_t              queue_line_q  [QueueDepth];
  logic               pop;

  assign pop = deliver_i && (queue_count_q != '0) && filled[queue_slot_q[0]] && !clear_i;
  assign unpin_valid = pop;
  assign unpin_slot = queue_slot_q[0];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      queue_count_q <= '0;
      for (int e = 0; e < QueueDepth; e++) begin
        queue_slot_q[e] <= '0;
        queue_line_q[e] <= '0;
      end
    end else if (clear_i) begin
      queue_count_q <= '0;
    end else begin
      queue_count_q <= queue_count_q + CountW'(pin_valid) - CountW'(pop);
      for (int e = 0; e < QueueDepth; e++) begin
        if (pop && (e < QueueDepth - 1)) begin
          queue_slot_q[e] <= queue_slot_q[e+1];
          queue_line_q[e] <= queue_line_q[e+1];
        end
        if (pin_valid && (CountW'(e) == queue_count_q - CountW'(pop))) begin
          queue_slot_q[e] <= pin_slot;
          queue_line_q[e] <= line_t'(u_dut.b_look_q.line);
        end
      end
    end
  end

  // the line each slot was last filled for
  line_t slot_line_q[Lines];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int s = 0; s < Lines; s++) begin
        slot_line_q[s] <= '0;
      end
    end else if (|fill_valid) begin
      slot_line_q[fill_slot] <= line_t'(fill_line);
    end
  end

  // pins of each slot against its queue entries
  logic [CountW-1:0] queued[Lines];

  always_comb begin
    for (int s = 0; s < Lines; s++) begin
      queued[s] = '0;
      for (int e = 0; e < QueueDepth; e++) begin
        if ((CountW'(e) < queue_count_q) && (queue_slot_q[e] == slot_t'(s))) begin
          queued[s] = queued[s] + 1'b1;
        end
      end
    end
  end

  // directory shadow for the induction: the tag ram word of a slot, and the set of each stage
  localparam int unsigned SetW = 2;
  localparam int unsigned TagW = RelLineW - SetW;

  logic [TagW-1:0] ram_tag[Lines];
  logic [SetW-1:0] a_set;
  logic [SetW-1:0] b_set;
  logic [Lines-1:0] filling;

  for (genvar s = 0; s < Lines; s++) begin : gen_shadow
    assign ram_tag[s] = u_dut.gen_way[s%2].u_ram.gen_flops.storage_q[s/2][KeyW+:TagW];
  end

  assign a_set = u_dut.a_look_q.rel[SetW-1:0];
  assign b_set = u_dut.b_look_q.rel[SetW-1:0];

  always_comb begin
    filling = '0;
    for (int c = 0; c < 4; c++) begin
      if (channel_busy_q[c]) begin
        filling[channel_slot_q[c]] = 1'b1;
      end
    end
  end

`ifdef FORMAL
  logic first_q = 1'b1;
  logic look_wait_q;
  logic [LineW+1:0] look_held_q;
  logic [2:0] watch_slot_q;

  always_ff @(posedge clk_i) begin
    first_q <= 1'b0;
    look_held_q <= {look_line_i, look_key_i};
    watch_slot_q <= watch_slot_i;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      look_wait_q <= 1'b0;
    end else begin
      look_wait_q <= look_valid_i && !look_ready && !clear_i;
    end
  end

  always_comb begin
    if (first_q) begin
      assume (!rst_ni);
    end
    if (rst_ni && !first_q) begin
      assume (watch_slot_i == watch_slot_q);
      if (look_wait_q && !clear_i) begin
        assume (look_valid_i && ({look_line_i, look_key_i} == look_held_q));
      end
    end
    if (rst_ni && look_valid_i) begin
      assume (look_line_i < line_t'(NumLines));
    end
  end

  always_comb begin
    if (rst_ni && !first_q && !clear_i) begin
      // a pinned line, or one still being filled, is never chosen as a victim
      if (u_dut.commit_miss) begin
        assert (u_dut.pins_q[u_dut.use_slot] == '0);
        for (int c = 0; c < 4; c++) begin
          assert (!channel_busy_q[c] || (channel_slot_q[c] != u_dut.use_slot));
        end
      end

      // the watched slot holds one pin per queue entry, and its line is the line of each of them
      assert (u_dut.pins_q[watch_slot_i] == PinW'(queued[watch_slot_i]));
      for (int e = 0; e < QueueDepth; e++) begin
        if ((CountW'(e) < queue_count_q) && (queue_slot_q[e] == watch_slot_i)) begin
          assert (slot_line_q[watch_slot_i] == queue_line_q[e]);
        end
      end

      // a delivery uses the line its check was made for
      if (pop) begin
        assert (slot_line_q[unpin_slot] == queue_line_q[0]);
      end

      // invariants that carry the induction
      for (int s = 0; s < Lines; s++) begin
        assert (u_dut.pins_q[s] == PinW'(queued[s]));
        if (u_dut.valid_q[s]) begin
          assert (ram_tag[s] == TagW'(slot_line_q[s] >> SetW));
          assert (slot_line_q[s][SetW-1:0] == slot_t'(s) >> 1);
          assert (slot_line_q[s] < line_t'(NumLines));
          assert (filling[s] == !u_dut.filled_q[s]);
        end else begin
          assert (!filling[s] && (u_dut.pins_q[s] == '0));
        end
        if (filling[s]) begin
          assert (u_dut.pins_q[s] != '0);
        end
      end
      for (int c = 0; c < 4; c++) begin
        for (int d = 0; d < 4; d++) begin
          if ((c < d) && channel_busy_q[c] && channel_busy_q[d]) begin
            assert (channel_slot_q[c] != channel_slot_q[d]);
          end
        end
        if (channel_busy_q[c]) begin
          assert (slot_line_q[channel_slot_q[c]][1:0] == 2'(c));
        end
      end
      for (int e = 0; e < QueueDepth; e++) begin
        if (CountW'(e) < queue_count_q) begin
          assert (u_dut.valid_q[queue_slot_q[e]]);
          assert (slot_line_q[queue_slot_q[e]] == queue_line_q[e]);
        end
      end
      assert (queue_count_q <= CountW'(QueueDepth));
      if (u_dut.a_valid_q) begin
        assert (u_dut.a_look_q.rel < RelLineW'(NumLines));
        assert (u_dut.a_look_q.line == LineAddrW'(u_dut.a_look_q.rel));
        assert (u_dut.a_look_q.first_beat == 2'd0 && u_dut.a_look_q.last_beat == 2'd3);
        for (int w = 0; w < 2; w++) begin
          assert (u_dut.a_way_valid_q[w] == u_dut.valid_q[{a_set, 1'(w)}]);
          if (u_dut.a_way_valid_q[w]) begin
            assert (u_dut.a_way_tag[w] == ram_tag[{a_set, 1'(w)}]);
          end
        end
      end
      if (u_dut.b_valid_q) begin
        assert (u_dut.b_look_q.rel < RelLineW'(NumLines));
        assert (u_dut.b_look_q.line == LineAddrW'(u_dut.b_look_q.rel));
        assert (u_dut.b_look_q.first_beat == 2'd0 && u_dut.b_look_q.last_beat == 2'd3);
        for (int w = 0; w < 2; w++) begin
          assert (u_dut.b_way_valid_q[w] == u_dut.valid_q[{b_set, 1'(w)}]);
          assert (u_dut.b_hit_q[w] == (u_dut.valid_q[{b_set, 1'(w)}] &&
                  (ram_tag[{b_set, 1'(w)}] == u_dut.b_look_q.rel[SetW+:TagW])));
        end
        if (u_dut.a_valid_q) begin
          assert (a_set != b_set);
        end
      end

      // a fill completes into a line that is valid and not yet filled
      for (int c = 0; c < 4; c++) begin
        if (done_valid[c]) begin
          assert (u_dut.valid_q[done_slot[c]] && !filled[done_slot[c]]);
        end
      end
    end
  end
`endif

endmodule
