module irz_wr_engine_port_sva #(
    parameter type axi_req_t = irz_pkg::axi_wr_req_t,
    parameter type axi_rsp_t = irz_pkg::axi_wr_rsp_t,
    parameter int unsigned WBound = 4,
    parameter int unsigned MergeHold = irz_wr_engine_pkg::MergeHold
) (
    input logic                                                       clk_i,
    input logic                                                       rst_ni,
    input irz_pkg::irz_region_t             [irz_pkg::NumRegions-1:0] region_i,
    input logic                                                       commit,
    input irz_wr_engine_pkg::irz_wr_stage_t                           s2_q,
    input logic                                                       data_idle_o,
    input axi_req_t                                                   axi_req_o,
    input axi_rsp_t                                                   axi_rsp_i
);

  localparam int unsigned ByteIdxW = irz_wr_engine_pkg::ByteIdxW;
  localparam int unsigned GranuleLog2 = irz_wr_engine_pkg::GranuleLog2;
  localparam int unsigned MaxBeats = 1 << irz_wr_engine_pkg::BeatIdxW;

  typedef struct packed {
    logic                 rec;
    irz_pkg::axi_addr_t   addr;
    int unsigned          len;
    irz_pkg::irz_region_e region;
    logic                 valid;
    irz_pkg::axi_addr_t   base;
    irz_pkg::axi_addr_t   limit;
  } burst_t;

  // one axi burst as beats and the client bursts it covers
  typedef struct packed {
    int unsigned beats;
    int unsigned bursts;
  } group_t;

  // a client burst may join the one before it in an axi burst
  function automatic logic joins(burst_t prior, burst_t next);
    return !prior.rec && !next.rec && (prior.region == next.region) &&
        (prior.addr[irz_pkg::AxiAddrW-1:GranuleLog2] == next.addr[irz_pkg::AxiAddrW-1:GranuleLog2]) &&
        (next.addr == prior.addr + irz_pkg::axi_addr_t'(prior.len + 1) * irz_pkg::BeatBytes);
  endfunction

  // committed client bursts, once in aw order and once in w order
  burst_t               aw_queue      [$];
  burst_t               w_queue       [$];

  // axi bursts whose aw was taken before their w beats ended, and the reverse; heads of both are
  // compared and leave together
  group_t               aw_groups     [$];
  group_t               w_groups      [$];
  logic                 b_queue       [$];

  int                   open_bursts;
  int unsigned          w_beat;
  int unsigned          w_axi_beat;
  int unsigned          w_bursts;
  int unsigned          w_wait;
  int unsigned          quiet;
  logic                 aw_fire;
  logic                 w_fire;
  logic                 b_fire;
  burst_t               committed;
  burst_t               w_head;
  logic                 w_known;
  logic                 w_burst_end;
  logic                 w_next_joins;
  logic                 w_aw_known;
  group_t               w_aw;
  logic                 w_outside;
  group_t               aw_group;
  group_t               aw_taken;
  logic                 aw_rec;
  logic                 aw_run_ok;
  logic                 aw_in_granule;
  logic                 groups_paired;
  logic                 aw_pending;
  logic                 groups_match;
  logic                 data_open;
  irz_pkg::irz_region_t region;

  assign aw_fire = axi_req_o.aw_valid && axi_rsp_i.aw_ready;
  assign w_fire  = axi_req_o.w_valid && axi_rsp_i.w_ready;
  assign b_fire  = axi_rsp_i.b_valid && axi_req_o.b_ready;

  always_comb begin
    region = '0;
    if (int'(s2_q.region) < irz_pkg::NumRegions) begin
      region = region_i[s2_q.region];
    end
    committed.rec = s2_q.rec;
    committed.addr = s2_q.burst_addr;
    committed.len = int'(s2_q.len);
    committed.region = s2_q.region;
    committed.valid = region.valid;
    committed.base = region.base;
    committed.limit = region.limit;

    // the aw covers a run of committed bursts from the head of the queue, each joining the one
    // before it, whose beats add up to awlen + 1
    aw_pending = (aw_queue.size() != 0);
    aw_group = '0;
    aw_rec = 1'b0;
    aw_run_ok = (aw_queue.size() != 0) && (axi_req_o.aw.addr == aw_queue[0].addr);
    for (int i = 0; i < MaxBeats; i++) begin
      if (aw_group.beats < int'(axi_req_o.aw.len) + 1) begin
        if (i >= aw_queue.size()) begin
          aw_run_ok = 1'b0;
        end else begin
          if (i > 0 && !joins(aw_queue[i-1], aw_queue[i])) begin
            aw_run_ok = 1'b0;
          end
          aw_rec = aw_rec || aw_queue[i].rec;
          aw_group.beats = aw_group.beats + aw_queue[i].len + 1;
          aw_group.bursts = i + 1;
        end
      end
    end
    aw_run_ok = aw_run_ok && (aw_group.beats == int'(axi_req_o.aw.len) + 1);
    aw_taken.beats = int'(axi_req_o.aw.len) + 1;
    aw_taken.bursts = aw_group.bursts;
    aw_in_granule = int'(axi_req_o.aw.addr[ByteIdxW+:GranuleLog2-ByteIdxW]) +
        int'(axi_req_o.aw.len) < MaxBeats;

    w_known = (w_queue.size() != 0);
    w_head = w_known ? w_queue[0] : committed;
    w_burst_end = (w_beat == w_head.len);
    w_next_joins = (w_queue.size() > 1) && joins(w_queue[0], w_queue[1]);

    // the aw of the axi burst the present w beat belongs to, once it is taken
    w_aw_known = (aw_groups.size() > w_groups.size()) ||
        (aw_fire && (aw_groups.size() == w_groups.size()));
    w_aw = (aw_groups.size() > w_groups.size()) ? aw_groups[w_groups.size()] : aw_taken;
    groups_paired = (aw_groups.size() != 0) && (w_groups.size() != 0);
    groups_match = groups_paired && (aw_groups[0] == w_groups[0]);

    // every strobed byte of a data beat against the region its client burst was checked with
    w_outside = !w_head.rec && !w_head.valid;
    for (int i = 0; i < irz_pkg::BeatBytes; i++) begin
      irz_pkg::axi_addr_t byte_addr;
      byte_addr = w_head.addr + irz_pkg::axi_addr_t'(w_beat) * irz_pkg::BeatBytes +
          irz_pkg::axi_addr_t'(i);
      if (!w_head.rec && axi_req_o.w.strb[i] &&
          ((byte_addr < w_head.base) || (byte_addr > w_head.limit))) begin
        w_outside = 1'b1;
      end
    end

    // a data burst is open from commit until its b response
    data_open = 1'b0;
    foreach (aw_queue[i]) begin
      if (!aw_queue[i].rec) begin
        data_open = 1'b1;
      end
    end
    foreach (w_queue[i]) begin
      if (!w_queue[i].rec) begin
        data_open = 1'b1;
      end
    end
    foreach (b_queue[i]) begin
      if (!b_queue[i]) begin
        data_open = 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      aw_queue.delete();
      w_queue.delete();
      aw_groups.delete();
      w_groups.delete();
      b_queue.delete();
      open_bursts <= 0;
      w_beat <= 0;
      w_axi_beat <= 0;
      w_bursts <= 0;
      w_wait <= 0;
      quiet <= 0;
    end else begin
      if (groups_paired) begin
        void'(aw_groups.pop_front());
        void'(w_groups.pop_front());
      end
      if (commit) begin
        aw_queue.push_back(committed);
        w_queue.push_back(committed);
      end

      if (aw_fire) begin
        for (int i = 0; i < aw_group.bursts; i++) begin
          void'(aw_queue.pop_front());
        end
        aw_groups.push_back(aw_taken);
        b_queue.push_back(aw_rec);
      end
      if (b_fire && b_queue.size() != 0) begin
        void'(b_queue.pop_front());
      end

      if (w_fire && w_known) begin
        if (w_burst_end || axi_req_o.w.last) begin
          void'(w_queue.pop_front());
          w_beat <= 0;
        end else begin
          w_beat <= w_beat + 1;
        end
        if (axi_req_o.w.last) begin
          w_groups.push_back('{beats: w_axi_beat + 1, bursts: w_bursts + 1});
          w_axi_beat <= 0;
          w_bursts   <= 0;
        end else begin
          w_axi_beat <= w_axi_beat + 1;
          w_bursts   <= w_bursts + int'(w_burst_end);
        end
      end

      quiet <= commit ? 0 : (quiet < MergeHold) ? quiet + 1 : quiet;
      open_bursts <= open_bursts + int'(aw_fire) - int'(w_fire && axi_req_o.w.last);
      if (open_bursts > 0 && !axi_req_o.w_valid) begin
        w_wait <= w_wait + 1;
      end else begin
        w_wait <= 0;
      end
    end
  end

  // an aw is one record burst alone or a run of data bursts in one granule and region
  property p_aw_committed;
    @(posedge clk_i) disable iff (!rst_ni)
    aw_fire |-> aw_run_ok && aw_in_granule && (!aw_rec || aw_group.bursts == 1);
  endproperty
  assert property (p_aw_committed);

  property p_aw_form;
    @(posedge clk_i) disable iff (!rst_ni)
    axi_req_o.aw_valid |-> axi_req_o.aw.size == irz_pkg::AxiSize64B &&
        axi_req_o.aw.burst == irz_pkg::AxiBurstIncr && aw_in_granule;
  endproperty
  assert property (p_aw_form);

  // a burst left open closes within MergeHold cycles of the last commit, so its aw is presented
  property p_merge_closes;
    @(posedge clk_i) disable iff (!rst_ni) aw_pending && quiet >= MergeHold |-> axi_req_o.aw_valid;
  endproperty
  assert property (p_merge_closes);

  // axi bursts of two and of three client bursts
  c_merge_two :
  cover property (@(posedge clk_i) disable iff (!rst_ni) aw_fire && aw_run_ok && aw_group.bursts == 2);
  c_merge_three :
  cover property (@(posedge clk_i) disable iff (!rst_ni) aw_fire && aw_run_ok && aw_group.bursts == 3);

  property p_w_committed;
    @(posedge clk_i) disable iff (!rst_ni) axi_req_o.w_valid |-> w_known;
  endproperty
  assert property (p_w_committed);

  property p_w_inside;
    @(posedge clk_i) disable iff (!rst_ni) w_fire |-> !w_outside;
  endproperty
  assert property (p_w_inside);

  // wlast only on the last beat of a client burst, and w runs on into the next client burst only
  // when that one may join
  property p_w_burst_end;
    @(posedge clk_i) disable iff (!rst_ni)
    w_fire |-> (axi_req_o.w.last ? w_burst_end : (!w_burst_end || w_next_joins));
  endproperty
  assert property (p_w_burst_end);

  property p_w_count;
    @(posedge clk_i) disable iff (!rst_ni)
    w_fire && w_aw_known |-> axi_req_o.w.last == (w_axi_beat + 1 == w_aw.beats);
  endproperty
  assert property (p_w_count);

  // w beats that ended before their aw was taken cover the same client bursts as that aw
  property p_w_grouping;
    @(posedge clk_i) disable iff (!rst_ni) groups_paired |-> groups_match;
  endproperty
  assert property (p_w_grouping);

  property p_w_follows_aw;
    @(posedge clk_i) disable iff (!rst_ni) w_wait < WBound;
  endproperty
  assert property (p_w_follows_aw);

  property p_idle_empty;
    @(posedge clk_i) disable iff (!rst_ni) data_idle_o |-> !data_open;
  endproperty
  assert property (p_idle_empty);

endmodule

bind irz_wr_engine_port irz_wr_engine_port_sva #(
    .axi_req_t(axi_req_t),
    .axi_rsp_t(axi_rsp_t),
    .MergeHold(MergeHold)
) u_port_sva (
    .clk_i      (clk_i),
    .rst_ni     (rst_ni),
    .region_i   (region_i),
    .commit     (commit),
    .s2_q       (s2_q),
    .data_idle_o(data_idle_o),
    .axi_req_o  (axi_req_o),
    .axi_rsp_i  (axi_rsp_i)
);
