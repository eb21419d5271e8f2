module irz_wr_engine_port #(
    parameter irz_pkg::irz_cfg_t Cfg = irz_pkg::IrzDefaultCfg,
    parameter type axi_req_t = irz_pkg::axi_wr_req_t,
    parameter type axi_rsp_t = irz_pkg::axi_wr_rsp_t,
    parameter int unsigned BeatBufDepth = irz_wr_engine_pkg::BeatBufDepth,
    parameter int unsigned AwQueueDepth = irz_wr_engine_pkg::AwQueueDepth,
    parameter int unsigned WOutDepth = irz_wr_engine_pkg::WOutDepth,
    parameter int unsigned MergeHold = irz_wr_engine_pkg::MergeHold
) (
    input  logic                                                       clk_i,
    input  logic                                                       rst_ni,
    input  logic                                                       active_i,
    input  irz_pkg::irz_region_t             [irz_pkg::NumRegions-1:0] region_i,
    input  logic                                                       stage_valid_i,
    input  irz_wr_engine_pkg::irz_wr_stage_t                           stage_i,
    output logic                                                       beat_room_o,
    output logic                                                       burst_room_o,
    output logic                                                       data_idle_o,
    output logic                                                       bounds_valid_o,
    output irz_pkg::axi_addr_t                                         bounds_addr_o,
    output logic                                                       write_error_valid_o,
    output irz_pkg::axi_addr_t                                         write_error_addr_o,
    output logic                                                       rec_b_valid_o,
    output logic                                                       rec_b_err_o,
    output axi_req_t                                                   axi_req_o,
    input  axi_rsp_t                                                   axi_rsp_i
);

  import irz_wr_engine_pkg::*;

  localparam int unsigned BufAddrW = $clog2(BeatBufDepth);
  localparam int unsigned BufPtrW = BufAddrW + 1;
  localparam int unsigned CntW = $clog2(Cfg.WrOutstanding + 1);
  localparam int unsigned AwCntW = $clog2(AwQueueDepth + 1);
  localparam int unsigned WOutCntW = $clog2(WOutDepth + 1);
  localparam int unsigned TagCntW = $clog2(Cfg.WrOutstanding + 1);
  localparam int unsigned WordW = $bits(irz_pkg::axi_w_t);
  localparam int unsigned HoldW = $clog2(MergeHold + 1);

  // check stage
  logic                                                  s1_valid_q;
  irz_wr_stage_t                                         s1_q;
  irz_pkg::irz_region_t                                  s1_region;
  logic                                                  s1_region_ok;
  logic                 [irz_pkg::AxiAddrW-ByteIdxW-1:0] s1_beat_line;
  irz_pkg::axi_addr_t                                    s1_low_addr;
  irz_pkg::axi_addr_t                                    s1_high_addr;
  logic                                                  s1_outside;
  logic                                                  s1_oob;

  // commit stage
  logic                                                  s2_valid_q;
  // the granule flag is consumed by the check stage
  /* verilator lint_off UNUSEDSIGNAL */
  irz_wr_stage_t                                         s2_q;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                                                  s2_oob_q;
  logic                                                  bad_q;
  logic                                                  burst_bad;
  logic                                                  write_beat;
  logic                                                  commit;
  logic                                                  drop;

  // merge
  logic                                                  open_q;
  irz_pkg::axi_addr_t                                    open_addr_q;
  logic                 [                  BeatIdxW-1:0] open_len_q;
  irz_pkg::irz_region_e                                  open_region_q;
  logic                 [                     HoldW-1:0] hold_q;
  logic                                                  chain_valid;
  logic                                                  chain_rec;
  irz_pkg::axi_addr_t                                    chain_addr;
  logic                 [                  BeatIdxW-1:0] chain_len;
  irz_pkg::irz_region_e                                  chain_region;
  logic                 [                    BeatIdxW:0] chain_end;
  logic                                                  s1_first;
  logic                                                  s1_continues;
  logic                                                  hold_over;
  logic                                                  close;
  logic                                                  merge;

  // staging buffer
  logic                 [                   BufPtrW-1:0] write_ptr_q;
  logic                 [                   BufPtrW-1:0] commit_ptr_q;
  logic                 [                   BufPtrW-1:0] release_ptr_q;
  logic                 [                   BufPtrW-1:0] read_ptr_q;
  logic                                                  read_pending_q;
  logic                 [              BeatBufDepth-1:0] last_q;
  logic                                                  read_last_q;
  logic                                                  ram_read;
  // only the low WordW bits of the padded word carry data
  /* verilator lint_off UNUSEDSIGNAL */
  logic                 [                StageWordW-1:0] ram_rdata;
  /* verilator lint_on UNUSEDSIGNAL */
  irz_pkg::axi_w_t                                       buf_word;
  irz_pkg::axi_w_t                                       w_word;
  logic                 [                   BufPtrW-1:0] staged_beats;
  logic                 [                   BufPtrW+1:0] used_beats;
  logic                                                  s1_writes;
  logic                                                  s2_writes;

  // output queues
  irz_pkg::axi_ax_t                                      aw_entry;
  logic                                                  aw_in_ready;
  logic                                                  aw_fire;
  logic                 [                    AwCntW-1:0] aw_queue_count;
  logic                                                  w_in_ready;
  logic                 [                  WOutCntW-1:0] w_count;
  logic                                                  w_fire;
  irz_wr_tag_t                                           tag_entry;
  // the pad bits of a tag are never read
  /* verilator lint_off UNUSEDSIGNAL */
  irz_wr_tag_t                                           tag_head;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                                                  tag_valid;
  logic                                                  tag_in_ready;
  logic                 [                   TagCntW-1:0] tag_count;
  logic                                                  b_fire;
  logic                                                  b_error;

  // outstanding counters
  logic                 [                      CntW-1:0] burst_cnt_q;
  logic                 [                      CntW-1:0] data_cnt_q;
  logic                 [                    AwCntW-1:0] aw_cnt_q;
  logic                                                  admit;
  logic                                                  admit_data;
  logic                                                  b_data;

  // region check
  always_comb begin
    s1_region = '0;
    for (int r = 0; r < irz_pkg::NumRegions; r++) begin
      if (s1_q.region == irz_pkg::irz_region_e'(r)) begin
        s1_region = region_i[r];
      end
    end
    s1_region_ok = s1_region.valid;
  end

  assign s1_beat_line = {
    s1_q.burst_addr[irz_pkg::AxiAddrW-1:GranuleLog2],
    s1_q.burst_addr[ByteIdxW+:BeatIdxW] + s1_q.index
  };
  assign s1_low_addr = {s1_beat_line, first_strobe(s1_q.strb)};
  assign s1_high_addr = {s1_beat_line, last_strobe(s1_q.strb)};
  assign s1_outside = (s1_low_addr < s1_region.base) || (s1_high_addr > s1_region.limit);
  assign s1_oob = !s1_q.rec && !s1_q.abandon && (!s1_region_ok || s1_q.crosses || s1_outside);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s1_valid_q <= 1'b0;
      s2_valid_q <= 1'b0;
      s2_oob_q <= 1'b0;
      bad_q <= 1'b0;
    end else begin
      s1_valid_q <= stage_valid_i;
      s2_valid_q <= s1_valid_q;
      s2_oob_q   <= s1_valid_q && s1_oob;
      if (s2_valid_q) begin
        bad_q <= !s2_q.last && burst_bad;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (stage_valid_i) begin
      s1_q <= stage_i;
    end
    if (s1_valid_q) begin
      s2_q <= s1_q;
    end
  end

  // commit or drop
  assign burst_bad = bad_q || s2_oob_q;
  assign write_beat = s2_valid_q && !s2_q.abandon && !burst_bad;
  assign commit = write_beat && s2_q.last;
  assign drop = s2_valid_q && s2_q.last && (s2_q.abandon || burst_bad);
  assign bounds_valid_o = drop && !s2_q.abandon;
  assign bounds_addr_o = s2_q.burst_addr;

  // merge: a committed data burst stays open while the next burst on the port continues it in
  // the same granule and region, and leaves as one axi burst with it; the chain is the open
  // burst together with the burst committed in this cycle
  assign chain_valid = open_q || commit;
  assign chain_rec = !open_q && s2_q.rec;
  assign chain_addr = open_q ? open_addr_q : s2_q.burst_addr;
  assign chain_region = open_q ? open_region_q : s2_q.region;
  assign chain_len = !open_q ? s2_q.len : commit ? open_len_q + s2_q.len + 1'b1 : open_len_q;
  assign chain_end = {1'b0, chain_addr[ByteIdxW+:BeatIdxW]} + {1'b0, chain_len} + 1'b1;

  assign s1_first = s1_valid_q && !s1_q.abandon && (s1_q.index == '0);
  assign s1_continues = !s1_q.rec && (s1_q.region == chain_region) &&
      (s1_q.burst_addr[irz_pkg::AxiAddrW-1:GranuleLog2] ==
       chain_addr[irz_pkg::AxiAddrW-1:GranuleLog2]) &&
      ({1'b0, s1_q.burst_addr[ByteIdxW+:BeatIdxW]} == chain_end);

  assign hold_over = open_q && !commit && (hold_q == HoldW'(MergeHold - 1));
  assign close = chain_valid &&
      (chain_rec || chain_end[BeatIdxW] || (s1_first && !s1_continues) || hold_over);
  assign merge = commit && open_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      open_q <= 1'b0;
      hold_q <= '0;
    end else begin
      open_q <= chain_valid && !close;
      hold_q <= (commit || close) ? '0 : open_q ? hold_q + 1'b1 : hold_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (commit) begin
      open_addr_q <= chain_addr;
      open_len_q <= chain_len;
      open_region_q <= chain_region;
    end
  end

  // staging pointers; beats up to the commit pointer are kept by a drop, and beats up to the
  // release pointer belong to closed bursts and may leave
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      write_ptr_q <= '0;
      commit_ptr_q <= '0;
      release_ptr_q <= '0;
      read_ptr_q <= '0;
      read_pending_q <= 1'b0;
      read_last_q <= 1'b0;
      last_q <= '0;
    end else begin
      if (drop) begin
        write_ptr_q <= commit_ptr_q;
      end else if (write_beat) begin
        write_ptr_q <= write_ptr_q + 1'b1;
      end
      if (commit) begin
        commit_ptr_q <= write_ptr_q + 1'b1;
      end
      if (close) begin
        release_ptr_q <= commit ? write_ptr_q + 1'b1 : commit_ptr_q;
      end
      if (ram_read) begin
        read_ptr_q  <= read_ptr_q + 1'b1;
        read_last_q <= last_q[read_ptr_q[BufAddrW-1:0]];
      end
      read_pending_q <= ram_read;

      // wlast of a merged burst is known only when the chain closes
      if (write_beat) begin
        last_q[write_ptr_q[BufAddrW-1:0]] <= commit && close;
      end
      if (close && !commit) begin
        last_q[BufAddrW'(commit_ptr_q-1'b1)] <= 1'b1;
      end
    end
  end

  assign buf_word.data = s2_q.data;
  assign buf_word.strb = s2_q.strb;
  assign buf_word.last = 1'b0;

  irz_ram_1r1w #(
      .Width(StageWordW),
      .Depth(BeatBufDepth)
  ) u_stage_ram (
      .clk_i  (clk_i),
      .we_i   (write_beat),
      .waddr_i(write_ptr_q[BufAddrW-1:0]),
      .wdata_i(StageWordW'(buf_word)),
      .re_i   (ram_read),
      .raddr_i(read_ptr_q[BufAddrW-1:0]),
      .rdata_o(ram_rdata)
  );

  // room is counted against the staged beats plus the beats in the two pipeline stages, so a beat
  // taken now always finds a slot and the pipeline never stalls; an abandon marker writes nothing
  assign staged_beats = write_ptr_q - read_ptr_q;
  assign s1_writes = s1_valid_q && !s1_q.abandon;
  assign s2_writes = s2_valid_q && !s2_q.abandon;
  assign used_beats = (BufPtrW + 2)'(staged_beats) + (BufPtrW + 2)'(s1_writes) +
      (BufPtrW + 2)'(s2_writes);
  assign beat_room_o = used_beats < (BufPtrW + 2)'(BeatBufDepth);

  // w data
  assign ram_read = (read_ptr_q != release_ptr_q) &&
      ((WOutCntW + 1)'(w_count) + (WOutCntW + 1)'(read_pending_q) < (WOutCntW + 1)'(WOutDepth));

  always_comb begin
    w_word = irz_pkg::axi_w_t'(ram_rdata[WordW-1:0]);
    w_word.last = read_last_q;
  end

  irz_fifo #(
      .T    (irz_pkg::axi_w_t),
      .Depth(WOutDepth)
  ) u_w_queue (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (1'b0),
      .in_valid_i (read_pending_q),
      .in_ready_o (w_in_ready),
      .in_data_i  (w_word),
      .out_valid_o(axi_req_o.w_valid),
      .out_ready_i(axi_rsp_i.w_ready),
      .out_data_o (axi_req_o.w),
      .count_o    (w_count)
  );

  assign w_fire = axi_req_o.w_valid && axi_rsp_i.w_ready;

  // aw
  always_comb begin
    aw_entry = '0;
    aw_entry.id = WrAxiId;
    aw_entry.addr = chain_addr;
    aw_entry.len = 8'(chain_len);
    aw_entry.size = irz_pkg::AxiSize64B;
    aw_entry.burst = irz_pkg::AxiBurstIncr;
    aw_entry.cache = WrAxiCache;
    aw_entry.prot = WrAxiProt;
  end

  irz_fifo #(
      .T    (irz_pkg::axi_ax_t),
      .Depth(AwQueueDepth)
  ) u_aw_queue (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (1'b0),
      .in_valid_i (close),
      .in_ready_o (aw_in_ready),
      .in_data_i  (aw_entry),
      .out_valid_o(axi_req_o.aw_valid),
      .out_ready_i(axi_rsp_i.aw_ready),
      .out_data_o (axi_req_o.aw),
      .count_o    (aw_queue_count)
  );

  assign aw_fire = axi_req_o.aw_valid && axi_rsp_i.aw_ready;

  // b, in aw order because every burst of the port uses one id
  assign tag_entry.rec = chain_rec;
  assign tag_entry.pad = '0;
  assign tag_entry.line = chain_addr[irz_pkg::AxiAddrW-1:ByteIdxW];

  irz_fifo_ram #(
      .T    (irz_wr_tag_t),
      .Depth(Cfg.WrOutstanding)
  ) u_tag_queue (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (1'b0),
      .in_valid_i (close),
      .in_ready_o (tag_in_ready),
      .in_data_i  (tag_entry),
      .out_valid_o(tag_valid),
      .out_ready_i(axi_rsp_i.b_valid && active_i),
      .out_data_o (tag_head),
      .count_o    (tag_count)
  );

  // b is always accepted out of reset, so a slave never waits on it
  assign axi_req_o.b_ready = active_i;
  assign b_fire = axi_rsp_i.b_valid && tag_valid && active_i;
  assign b_error = axi_rsp_i.b.resp[1];
  assign b_data = b_fire && !tag_head.rec;

  assign write_error_valid_o = b_data && b_error;
  assign write_error_addr_o = {tag_head.line, ByteIdxW'(0)};
  assign rec_b_valid_o = b_fire && tag_head.rec;
  assign rec_b_err_o = b_error;

  // outstanding counters
  assign admit = stage_valid_i && !stage_i.abandon && (stage_i.index == '0);
  assign admit_data = admit && !stage_i.rec;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      burst_cnt_q <= '0;
      data_cnt_q <= '0;
      aw_cnt_q <= '0;
    end else begin
      burst_cnt_q <= burst_cnt_q + CntW'(admit) - CntW'(drop) - CntW'(merge) - CntW'(b_fire);
      data_cnt_q <= data_cnt_q + CntW'(admit_data) - CntW'(drop) - CntW'(merge) - CntW'(b_data);
      aw_cnt_q <= aw_cnt_q + AwCntW'(admit) - AwCntW'(drop) - AwCntW'(merge) - AwCntW'(aw_fire);
    end
  end

  assign burst_room_o = (burst_cnt_q < CntW'(Cfg.WrOutstanding)) &&
      (aw_cnt_q < AwCntW'(AwQueueDepth));
  assign data_idle_o = (data_cnt_q == '0);

`ifndef SYNTHESIS
  // a flop whose reset saw no falling edge in simulation takes its reset value at the first clock
  // edge, so the checks of outputs in reset start after that edge
  logic first_edge_q;

  initial begin
    first_edge_q = 1'b0;
  end

  always @(posedge clk_i) begin
    first_edge_q <= 1'b1;
  end

  // shadow check of every strobed byte, independent of the encoder path
  logic                 shadow_outside_q;
  logic                 shadow_beat_outside;
  logic                 shadow_region_ok;
  irz_pkg::irz_region_t shadow_region;
  irz_pkg::axi_addr_t   shadow_beat_addr;
  irz_pkg::axi_addr_t   shadow_byte_addr;

  always_comb begin
    shadow_region = '0;
    shadow_region_ok = 1'b0;
    if (int'(s2_q.region) < irz_pkg::NumRegions) begin
      shadow_region = region_i[s2_q.region];
      shadow_region_ok = shadow_region.valid;
    end
    shadow_beat_addr = s2_q.burst_addr + irz_pkg::axi_addr_t'(s2_q.index) * irz_pkg::BeatBytes;
    shadow_beat_outside = !shadow_region_ok;
    shadow_byte_addr = '0;
    for (int i = 0; i < irz_pkg::BeatBytes; i++) begin
      shadow_byte_addr = shadow_beat_addr + irz_pkg::axi_addr_t'(i);
      if (s2_q.strb[i] &&
          ((shadow_byte_addr < shadow_region.base) || (shadow_byte_addr > shadow_region.limit))) begin
        shadow_beat_outside = 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      shadow_outside_q <= 1'b0;
    end else if (s2_valid_q) begin
      shadow_outside_q <= !s2_q.last && (shadow_outside_q || shadow_beat_outside);
    end
  end

  // w beats per burst in aw order
  int unsigned wlen_queue  [$];
  int unsigned wbeat_count;
  int unsigned wlen_head;
  logic        wlen_known;

  always_comb begin
    wlen_known = (wlen_queue.size() != 0);
    wlen_head  = wlen_known ? wlen_queue[0] : 0;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wlen_queue.delete();
      wbeat_count <= 0;
    end else begin
      if (close) begin
        wlen_queue.push_back(int'(chain_len));
      end
      if (w_fire && wlen_known) begin
        if (axi_req_o.w.last) begin
          void'(wlen_queue.pop_front());
          wbeat_count <= 0;
        end else begin
          wbeat_count <= wbeat_count + 1;
        end
      end
    end
  end

  property p_wlast;
    @(posedge clk_i) disable iff (!rst_ni)
    w_fire |-> wlen_known && (axi_req_o.w.last == (wbeat_count == wlen_head));
  endproperty
  assert property (p_wlast);

  property p_commit_inside;
    @(posedge clk_i) disable iff (!rst_ni)
    commit && !s2_q.rec |-> !shadow_outside_q && !shadow_beat_outside;
  endproperty
  assert property (p_commit_inside);

  property p_commit_in_granule;
    @(posedge clk_i) disable iff (!rst_ni)
    commit |-> ({1'b0, s2_q.burst_addr[ByteIdxW+:BeatIdxW]} + {1'b0, s2_q.len}) <= 3'd3;
  endproperty
  assert property (p_commit_in_granule);

  property p_chain_in_granule;
    @(posedge clk_i) disable iff (!rst_ni)
    chain_valid |-> ({1'b0, chain_addr[ByteIdxW+:BeatIdxW]} + {1'b0, chain_len}) <= 3'd3;
  endproperty
  assert property (p_chain_in_granule);

  // a burst committed while a chain is open continues it, and records never join one
  property p_merge_continues;
    @(posedge clk_i) disable iff (!rst_ni)
    merge |-> !s2_q.rec && (s2_q.region == open_region_q) &&
        (s2_q.burst_addr == open_addr_q + (irz_pkg::axi_addr_t'(open_len_q) + 1'b1) * irz_pkg::axi_addr_t'(irz_pkg::BeatBytes));
  endproperty
  assert property (p_merge_continues);

  // an open chain holds unreleased beats of a data burst and closes within MergeHold idle cycles
  property p_open_held;
    @(posedge clk_i) disable iff (!rst_ni)
    open_q |-> (hold_q < HoldW'(MergeHold)) && (data_cnt_q != '0) && (release_ptr_q != commit_ptr_q);
  endproperty
  assert property (p_open_held);

  property p_rec_alone;
    @(posedge clk_i) disable iff (!rst_ni) commit && s2_q.rec |-> !open_q && close;
  endproperty
  assert property (p_rec_alone);

  property p_aw_stable;
    @(posedge clk_i) disable iff (!rst_ni)
    axi_req_o.aw_valid && !axi_rsp_i.aw_ready |=> axi_req_o.aw_valid && $stable(
        axi_req_o.aw
    );
  endproperty
  assert property (p_aw_stable);

  property p_w_stable;
    @(posedge clk_i) disable iff (!rst_ni)
    axi_req_o.w_valid && !axi_rsp_i.w_ready |=> axi_req_o.w_valid && $stable(
        axi_req_o.w
    );
  endproperty
  assert property (p_w_stable);

  property p_aw_aligned;
    @(posedge clk_i) disable iff (!rst_ni)
    axi_req_o.aw_valid |-> axi_req_o.aw.addr[ByteIdxW-1:0] == '0 && axi_req_o.aw.len < 8'd4;
  endproperty
  assert property (p_aw_aligned);

  property p_queues_have_room;
    @(posedge clk_i) disable iff (!rst_ni) close |-> aw_in_ready && tag_in_ready;
  endproperty
  assert property (p_queues_have_room);

  property p_w_lands;
    @(posedge clk_i) disable iff (!rst_ni) read_pending_q |-> w_in_ready;
  endproperty
  assert property (p_w_lands);

  property p_b_expected;
    @(posedge clk_i) disable iff (!rst_ni) axi_rsp_i.b_valid |-> tag_valid;
  endproperty
  assert property (p_b_expected);

  property p_burst_cnt_bound;
    @(posedge clk_i) disable iff (!rst_ni)
    burst_cnt_q <= CntW'(Cfg.WrOutstanding) && data_cnt_q <= burst_cnt_q &&
        CntW'(tag_count) <= burst_cnt_q;
  endproperty
  assert property (p_burst_cnt_bound);

  property p_aw_cnt_bound;
    @(posedge clk_i) disable iff (!rst_ni)
    aw_cnt_q <= AwCntW'(AwQueueDepth) && aw_queue_count <= aw_cnt_q;
  endproperty
  assert property (p_aw_cnt_bound);

  property p_buffer_bound;
    @(posedge clk_i) disable iff (!rst_ni)
    used_beats <= (BufPtrW + 2)'(BeatBufDepth) &&
        (release_ptr_q - read_ptr_q) <= (commit_ptr_q - read_ptr_q) &&
        (commit_ptr_q - read_ptr_q) <= staged_beats;
  endproperty
  assert property (p_buffer_bound);

  property p_no_underflow;
    @(posedge clk_i) disable iff (!rst_ni)
    !(burst_cnt_q == '0 && (drop || b_fire)) && !(aw_cnt_q == '0 && (drop || aw_fire));
  endproperty
  assert property (p_no_underflow);

  property p_idle_in_reset;
    @(posedge clk_i) disable iff (!first_edge_q) !rst_ni |-> !axi_req_o.aw_valid && !axi_req_o.w_valid && !axi_req_o.b_ready;
  endproperty
  assert property (p_idle_in_reset);
`endif

endmodule
