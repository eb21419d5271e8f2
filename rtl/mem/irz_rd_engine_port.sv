module irz_rd_engine_port #(
    parameter irz_pkg::irz_cfg_t Cfg = irz_pkg::IrzDefaultCfg,
    parameter type axi_req_t = irz_pkg::axi_rd_req_t,
    parameter type axi_rsp_t = irz_pkg::axi_rd_rsp_t,
    parameter int unsigned NumClients = irz_pkg::NumRdClients,
    localparam int unsigned NumIds = Cfg.RdIds,
    localparam int unsigned IdW = $clog2(Cfg.RdIds),
    localparam int unsigned ClientW = $clog2(NumClients),
    localparam int unsigned NumBanks = irz_pkg::MaxBurstBeats,
    localparam int unsigned BeatW = $clog2(irz_pkg::MaxBurstBeats)
) (
    input  logic                                  clk_i,
    input  logic                                  rst_ni,
    input  logic                                  active_i,
    input  logic                                  kill_i,
    output logic                                  busy_o,
    input  logic                 [NumClients-1:0] issue_valid_i,
    input  irz_pkg::irz_rd_req_t                  issue_req_i  [NumClients],
    output logic                 [NumClients-1:0] issue_grant_o,
    output logic                 [       IdW-1:0] issue_id_o,
    input  logic                 [NumClients-1:0] fetch_valid_i,
    input  logic                 [     BeatW-1:0] fetch_beat_i [NumClients],
    input  logic                 [       IdW-1:0] fetch_id_i   [NumClients],
    input  logic                 [NumClients-1:0] fetch_last_i,
    output logic                 [NumClients-1:0] fetch_grant_o,
    output irz_pkg::axi_data_t                    bank_rdata_o [  NumBanks],
    output logic                 [    NumIds-1:0] done_o,
    output logic                 [    NumIds-1:0] fail_o,
    output logic                                  err_valid_o,
    output irz_pkg::axi_addr_t                    err_addr_o,
    output axi_req_t                              axi_req_o,
    input  axi_rsp_t                              axi_rsp_i
);

  localparam int unsigned UsedW = $clog2(NumIds + 1);
  localparam int unsigned AddrW = irz_pkg::AxiAddrW;
  localparam int unsigned LineW = AddrW - $clog2(irz_pkg::BeatBytes);
  localparam logic [3:0] ArCache = 4'b0011;

  if (NumIds > 2 ** irz_pkg::AxiIdW) begin : gen_ids_check
    $error("irz_rd_engine_port: RdIds exceeds the AXI ID space");
  end

  // id table
  logic             [    NumIds-1:0] busy_q;
  logic             [    NumIds-1:0] busy_d;
  logic             [    NumIds-1:0] discard_q;
  logic             [    NumIds-1:0] discard_d;
  logic             [    NumIds-1:0] done_q;
  logic             [    NumIds-1:0] done_d;
  logic             [    NumIds-1:0] fail_q;
  logic             [    NumIds-1:0] fail_d;
  logic             [    NumIds-1:0] release_ids;
  logic             [     BeatW-1:0] count_q       [    NumIds];
  logic             [     BeatW-1:0] count_d       [    NumIds];
  logic             [     BeatW-1:0] len_q         [    NumIds];
  logic             [     BeatW-1:0] len_d         [    NumIds];
  logic             [   ClientW-1:0] owner_q       [    NumIds];
  logic             [   ClientW-1:0] owner_d       [    NumIds];

  // issue
  logic             [NumClients-1:0] quota_ok;
  logic             [NumClients-1:0] issue_req;
  logic             [NumClients-1:0] issue_grant;
  logic             [   ClientW-1:0] issue_client;
  logic                              issue;
  logic                              can_issue;
  logic                              cand_valid_q;
  logic             [       IdW-1:0] cand_q;
  logic                              first_found;
  logic             [       IdW-1:0] first_id;
  logic                              next_found;
  logic             [       IdW-1:0] next_id;
  logic             [     UsedW-1:0] used_q        [NumClients];
  irz_pkg::axi_ax_t                  ar_in;
  logic                              ar_in_ready;

  // arrivals
  logic                              r_valid_q;
  irz_pkg::axi_r_t                   r_q;
  logic             [       IdW-1:0] r_id;
  logic                              r_id_in_range;
  logic                              r_known;
  logic             [     BeatW-1:0] r_beat;
  logic                              r_at_len;
  logic                              r_extra;
  logic                              r_proto;
  logic                              r_accept;
  logic                              r_fail;
  logic                              r_done;
  logic                              r_keep;
  logic                              err_now;
  logic                              err_pending_q;
  logic                              err_unknown_q;
  logic             [     AddrW-1:0] err_addr;

  // returns
  logic             [  NumBanks-1:0] bank_req_any;
  logic             [NumClients-1:0] bank_grant    [  NumBanks];
  logic             [   ClientW-1:0] bank_client   [  NumBanks];
  logic             [       IdW-1:0] bank_id       [  NumBanks];
  logic             [  NumBanks-1:0] free_valid;

  assign done_o = done_q;
  assign fail_o = fail_q;

  // free id search
  always_comb begin
    first_found = 1'b0;
    first_id = '0;
    next_found = 1'b0;
    next_id = '0;
    for (int i = NumIds - 1; i >= 0; i--) begin
      if (!busy_q[i]) begin
        first_found = 1'b1;
        first_id = IdW'(i);
        if (!(cand_valid_q && (cand_q == IdW'(i)))) begin
          next_found = 1'b1;
          next_id = IdW'(i);
        end
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cand_valid_q <= 1'b0;
      cand_q <= '0;
    end else if (issue) begin
      cand_valid_q <= next_found;
      cand_q <= next_id;
    end else if (!cand_valid_q) begin
      cand_valid_q <= first_found;
      cand_q <= first_id;
    end
  end

  // issue arbitration
  for (genvar c = 0; c < NumClients; c++) begin : gen_quota
    localparam int unsigned Quota = irz_pkg::rd_quota(Cfg, c);
    assign quota_ok[c] = (used_q[c] < UsedW'(Quota));
  end

  assign can_issue = cand_valid_q && ar_in_ready && active_i && !kill_i;
  assign issue_req = (can_issue) ? (issue_valid_i & quota_ok) : '0;

  irz_rr_arb #(
      .N(NumClients)
  ) u_issue_arb (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .req_i      (issue_req),
      .grant_o    (issue_grant),
      .grant_idx_o(issue_client),
      .advance_i  (1'b1)
  );

  assign issue = |issue_grant;
  assign issue_grant_o = issue_grant;
  assign issue_id_o = cand_q;

  always_comb begin
    ar_in = '0;
    ar_in.id = irz_pkg::AxiIdW'(cand_q);
    ar_in.addr = issue_req_i[issue_client].addr;
    ar_in.len = 8'(issue_req_i[issue_client].len);
    ar_in.size = irz_pkg::AxiSize64B;
    ar_in.burst = irz_pkg::AxiBurstIncr;
    ar_in.cache = ArCache;
  end

  irz_skid #(
      .T(irz_pkg::axi_ax_t)
  ) u_ar_slice (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (issue),
      .in_ready_o (ar_in_ready),
      .in_data_i  (ar_in),
      .out_valid_o(axi_req_o.ar_valid),
      .out_ready_i(axi_rsp_i.ar_ready),
      .out_data_o (axi_req_o.ar)
  );

  assign axi_req_o.r_ready = active_i;

  // quota counters
  for (genvar c = 0; c < NumClients; c++) begin : gen_used
    logic             used_inc;
    logic [UsedW-1:0] used_dec;

    assign used_inc = issue && (issue_client == ClientW'(c));

    // a bank grants only the owner of the id it returns, so the grant replaces the owner table
    // lookup, which does not fit in the cycle ahead of the counter
    always_comb begin
      used_dec = '0;
      for (int b = 0; b < NumBanks; b++) begin
        if (bank_grant[b][c] && fetch_last_i[c]) begin
          used_dec = used_dec + 1'b1;
        end
      end
    end

    // discarded bursts never return their quota, because the count is cleared while kill is high.
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        used_q[c] <= '0;
      end else if (kill_i) begin
        used_q[c] <= '0;
      end else begin
        used_q[c] <= used_q[c] + UsedW'(used_inc) - used_dec;
      end
    end
  end

  // response register
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      r_valid_q <= 1'b0;
    end else begin
      r_valid_q <= axi_rsp_i.r_valid && active_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (axi_rsp_i.r_valid && active_i) begin
      r_q <= axi_rsp_i.r;
    end
  end

  // beat position and checks
  assign r_id = r_q.id[IdW-1:0];
  if (IdW < irz_pkg::AxiIdW) begin : gen_id_range
    assign r_id_in_range = (r_q.id[irz_pkg::AxiIdW-1:IdW] == '0);
  end else begin : gen_id_full
    assign r_id_in_range = 1'b1;
  end
  assign r_known = r_valid_q && r_id_in_range && busy_q[r_id];
  assign r_beat = count_q[r_id];
  assign r_at_len = (r_beat == len_q[r_id]);
  assign r_extra = done_q[r_id];
  assign r_proto = r_extra || (r_q.last != r_at_len);
  assign r_accept = r_known && !r_extra;
  assign r_fail = r_q.resp[1] || r_proto;
  assign r_done = r_accept && (r_q.last || r_at_len);
  assign r_keep = r_accept && !discard_q[r_id] && !kill_i;

  // first error of a kept burst
  assign err_now = r_valid_q && !kill_i &&
      (!(r_id_in_range && busy_q[r_id]) || (r_fail && !discard_q[r_id] && !fail_q[r_id]));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      err_pending_q <= 1'b0;
      err_unknown_q <= 1'b0;
    end else begin
      err_pending_q <= err_now;
      err_unknown_q <= !(r_id_in_range && busy_q[r_id]);
    end
  end

  // stored as a full address with a zero offset so the ram tiles onto 64-bit regfiles
  irz_ram_1r1w #(
      .Width(AddrW),
      .Depth(NumIds)
  ) u_addr_ram (
      .clk_i  (clk_i),
      .we_i   (issue),
      .waddr_i(cand_q),
      .wdata_i({ar_in.addr[AddrW-1-:LineW], {(AddrW - LineW) {1'b0}}}),
      .re_i   (err_now),
      .raddr_i(r_id),
      .rdata_o(err_addr)
  );

  assign err_valid_o = err_pending_q;
  assign err_addr_o  = (err_unknown_q) ? '0 : err_addr;

  // reorder banks, one per beat position
  for (genvar b = 0; b < NumBanks; b++) begin : gen_bank
    logic [NumClients-1:0] bank_req;

    always_comb begin
      for (int c = 0; c < NumClients; c++) begin
        bank_req[c] = fetch_valid_i[c] && (fetch_beat_i[c] == BeatW'(b)) && !kill_i;
      end
    end

    irz_rr_arb #(
        .N(NumClients)
    ) u_bank_arb (
        .clk_i      (clk_i),
        .rst_ni     (rst_ni),
        .req_i      (bank_req),
        .grant_o    (bank_grant[b]),
        .grant_idx_o(bank_client[b]),
        .advance_i  (1'b1)
    );

    assign bank_req_any[b] = |bank_req;
    assign bank_id[b] = fetch_id_i[bank_client[b]];
    assign free_valid[b] = bank_req_any[b] && fetch_last_i[bank_client[b]];

    irz_ram_1r1w #(
        .Width(irz_pkg::AxiDataW),
        .Depth(NumIds)
    ) u_rob (
        .clk_i  (clk_i),
        .we_i   (r_keep && (r_beat == BeatW'(b))),
        .waddr_i(r_id),
        .wdata_i(r_q.data),
        .re_i   (bank_req_any[b]),
        .raddr_i(bank_id[b]),
        .rdata_o(bank_rdata_o[b])
    );
  end

  always_comb begin
    fetch_grant_o = '0;
    for (int b = 0; b < NumBanks; b++) begin
      fetch_grant_o = fetch_grant_o | bank_grant[b];
    end
  end

  // id table next state
  always_comb begin
    busy_d = busy_q;
    discard_d = discard_q;
    done_d = done_q;
    fail_d = fail_q;
    count_d = count_q;
    len_d = len_q;
    owner_d = owner_q;

    if (r_accept) begin
      count_d[r_id] = r_beat + 1'b1;
      done_d[r_id]  = r_done;
    end
    if (r_known && r_fail) begin
      fail_d[r_id] = 1'b1;
    end

    for (int b = 0; b < NumBanks; b++) begin
      if (free_valid[b]) begin
        busy_d[bank_id[b]] = 1'b0;
      end
    end

    if (issue) begin
      busy_d[cand_q] = 1'b1;
      discard_d[cand_q] = 1'b0;
      done_d[cand_q] = 1'b0;
      fail_d[cand_q] = 1'b0;
      count_d[cand_q] = '0;
      len_d[cand_q] = issue_req_i[issue_client].len;
      owner_d[cand_q] = issue_client;
    end

    // kill marks every outstanding burst for discard. a complete burst frees its id at once and the
    // others free theirs on their last beat, so no id is reused while the memory still owes beats.
    if (kill_i) begin
      discard_d = busy_d;
    end
    release_ids = done_d & discard_d;
    busy_d = busy_d & ~release_ids;
    discard_d = discard_d & ~release_ids;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      busy_q <= '0;
      discard_q <= '0;
      done_q <= '0;
      fail_q <= '0;
    end else begin
      busy_q <= busy_d;
      discard_q <= discard_d;
      done_q <= done_d;
      fail_q <= fail_d;
    end
  end

  // burst fields are written at allocation and read only while the id is busy.
  always_ff @(posedge clk_i) begin
    count_q <= count_d;
    len_q   <= len_d;
    owner_q <= owner_d;
  end

  assign busy_o = (|busy_q) || r_valid_q || err_pending_q;

`ifndef SYNTHESIS
  function automatic int unsigned kept_ids_of(logic [ClientW-1:0] client);
    int unsigned n = 0;
    for (int i = 0; i < NumIds; i++) begin
      if (busy_q[i] && !discard_q[i] && (owner_q[i] == client)) begin
        n++;
      end
    end
    return n;
  endfunction

  property p_ar_hold;
    @(posedge clk_i) disable iff (!rst_ni)
    axi_req_o.ar_valid && !axi_rsp_i.ar_ready |=> axi_req_o.ar_valid && $stable(
        axi_req_o.ar
    );
  endproperty
  assert property (p_ar_hold);

  property p_issue_free_id;
    @(posedge clk_i) disable iff (!rst_ni) issue |-> !busy_q[cand_q];
  endproperty
  assert property (p_issue_free_id);

  property p_cand_free;
    @(posedge clk_i) disable iff (!rst_ni) cand_valid_q |-> !busy_q[cand_q];
  endproperty
  assert property (p_cand_free);

  property p_no_issue_in_kill;
    @(posedge clk_i) disable iff (!rst_ni) kill_i |-> !issue;
  endproperty
  assert property (p_no_issue_in_kill);

  property p_r_known_id;
    @(posedge clk_i) disable iff (!rst_ni) r_valid_q |-> r_id_in_range && busy_q[r_id];
  endproperty
  assert property (p_r_known_id);

  property p_r_beats_within_len;
    @(posedge clk_i) disable iff (!rst_ni) r_known |-> !r_extra;
  endproperty
  assert property (p_r_beats_within_len);

  property p_r_last_matches_len;
    @(posedge clk_i) disable iff (!rst_ni) r_known |-> (r_q.last == r_at_len);
  endproperty
  assert property (p_r_last_matches_len);

  for (genvar b = 0; b < NumBanks; b++) begin : gen_bank_check
    property p_fetch_done_and_owned;
      @(posedge clk_i) disable iff (!rst_ni)
      bank_req_any[b] |-> busy_q[bank_id[b]] && done_q[bank_id[b]] && !discard_q[bank_id[b]] &&
          (owner_q[bank_id[b]] == bank_client[b]);
    endproperty
    assert property (p_fetch_done_and_owned);

    property p_fetch_last_at_len;
      @(posedge clk_i) disable iff (!rst_ni)
      bank_req_any[b] |-> fetch_last_i[bank_client[b]] == (BeatW'(b) == len_q[bank_id[b]]);
    endproperty
    assert property (p_fetch_last_at_len);

    if (b > 0) begin : gen_len_check
      property p_fetch_within_len;
        @(posedge clk_i) disable iff (!rst_ni) bank_req_any[b] |-> len_q[bank_id[b]] >= BeatW'(b);
      endproperty
      assert property (p_fetch_within_len);
    end
  end

  for (genvar c = 0; c < NumClients; c++) begin : gen_client_check
    localparam int unsigned Quota = irz_pkg::rd_quota(Cfg, c);

    property p_quota_kept;
      @(posedge clk_i) disable iff (!rst_ni) used_q[c] <= UsedW'(Quota);
    endproperty
    assert property (p_quota_kept);

    property p_quota_counts_ids;
      @(posedge clk_i) disable iff (!rst_ni) used_q[c] == UsedW'(kept_ids_of(
          ClientW'(c)
      ));
    endproperty
    assert property (p_quota_counts_ids);
  end

  property p_count_below_len;
    @(posedge clk_i) disable iff (!rst_ni) r_known && !r_extra |-> r_beat <= len_q[r_id];
  endproperty
  assert property (p_count_below_len);

  property p_discard_only_busy;
    @(posedge clk_i) disable iff (!rst_ni) (discard_q & ~busy_q) == '0;
  endproperty
  assert property (p_discard_only_busy);

  property p_kill_discards_all;
    @(posedge clk_i) disable iff (!rst_ni) $past(
        kill_i
    ) |-> discard_q == busy_q;
  endproperty
  assert property (p_kill_discards_all);
`endif

endmodule
