module irz_rd_engine_port #(
    parameter irz_pkg::irz_cfg_t Cfg = irz_pkg::IrzDefaultCfg,
    parameter type axi_req_t = irz_pkg::axi_rd_req_t,
    parameter type axi_rsp_t = irz_pkg::axi_rd_rsp_t,
    parameter int unsigned NumClients = irz_pkg::NumRdClients,
    localparam int unsigned NumIds = Cfg.RdIds,
    localparam int unsigned IdW = $clog2(Cfg.RdIds),
    localparam int unsigned NumSlots = Cfg.RdIds,
    localparam int unsigned SlotW = $clog2(Cfg.RdIds),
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
    output logic                 [     SlotW-1:0] issue_slot_o,
    output logic                 [       IdW-1:0] issue_id_o,
    input  logic                 [NumClients-1:0] fetch_valid_i,
    input  logic                 [     BeatW-1:0] fetch_beat_i [NumClients],
    input  logic                 [     SlotW-1:0] fetch_slot_i [NumClients],
    input  logic                 [NumClients-1:0] fetch_last_i,
    output logic                 [NumClients-1:0] fetch_grant_o,
    output irz_pkg::axi_data_t                    bank_rdata_o [  NumBanks],
    output logic                 [  NumSlots-1:0] done_o,
    output logic                 [  NumSlots-1:0] fail_o,
    output logic                                  err_valid_o,
    output irz_pkg::axi_addr_t                    err_addr_o,
    output axi_req_t                              axi_req_o,
    input  axi_rsp_t                              axi_rsp_i
);

  localparam int unsigned IdUsedW = $clog2(NumIds + 1);
  localparam int unsigned SlotUsedW = $clog2(NumSlots + 1);
  localparam int unsigned AddrW = irz_pkg::AxiAddrW;
  localparam int unsigned LineW = AddrW - $clog2(irz_pkg::BeatBytes);
  localparam logic [3:0] ArCache = 4'b0011;

  function automatic int unsigned reserve_sum();
    int unsigned sum = 0;
    for (int c = 0; c < NumClients; c++) begin
      sum += irz_pkg::rd_slot_reserve(Cfg, c);
    end
    return sum;
  endfunction

  localparam int unsigned SharedSlots = NumSlots - reserve_sum();

  if (NumIds > 2 ** irz_pkg::AxiIdW) begin : gen_ids_check
    $error("irz_rd_engine_port: RdIds exceeds the AXI ID space");
  end
  if (reserve_sum() > NumSlots) begin : gen_reserve_check
    $error("irz_rd_engine_port: slot reserves exceed the reorder slots");
  end

  // id table
  logic             [    NumIds-1:0] id_busy_q;
  logic             [    NumIds-1:0] id_busy_d;
  logic             [    NumIds-1:0] discard_q;
  logic             [    NumIds-1:0] discard_d;
  logic             [    NumIds-1:0] id_fail_q;
  logic             [    NumIds-1:0] id_fail_d;
  logic             [     BeatW-1:0] count_q           [    NumIds];
  logic             [     BeatW-1:0] count_d           [    NumIds];
  logic             [     BeatW-1:0] len_q             [    NumIds];
  logic             [     BeatW-1:0] len_d             [    NumIds];
  logic             [     SlotW-1:0] slot_of_q         [    NumIds];
  logic             [     SlotW-1:0] slot_of_d         [    NumIds];
  logic             [   ClientW-1:0] owner_q           [    NumIds];
  logic             [   ClientW-1:0] owner_d           [    NumIds];

  // reorder slots
  logic             [  NumSlots-1:0] slot_busy_q;
  logic             [  NumSlots-1:0] slot_busy_d;
  logic             [  NumSlots-1:0] done_q;
  logic             [  NumSlots-1:0] done_d;
  logic             [  NumSlots-1:0] fail_q;
  logic             [  NumSlots-1:0] fail_d;

  // issue
  logic             [NumClients-1:0] quota_ok;
  logic             [NumClients-1:0] slot_ok;
  logic             [NumClients-1:0] below_reserve;
  logic             [NumClients-1:0] issue_req;
  logic             [NumClients-1:0] issue_grant;
  logic             [   ClientW-1:0] issue_client;
  logic                              issue;
  logic                              can_issue;
  logic                              id_cand_valid_q;
  logic             [       IdW-1:0] id_cand_q;
  logic                              id_first_found;
  logic             [       IdW-1:0] id_first;
  logic                              id_next_found;
  logic             [       IdW-1:0] id_next;
  logic                              slot_cand_valid_q;
  logic             [     SlotW-1:0] slot_cand_q;
  logic                              slot_first_found;
  logic             [     SlotW-1:0] slot_first;
  logic                              slot_next_found;
  logic             [     SlotW-1:0] slot_next;
  logic             [   IdUsedW-1:0] id_used_q         [NumClients];
  logic             [ SlotUsedW-1:0] slot_used_q       [NumClients];
  logic             [ SlotUsedW-1:0] shared_used_q;
  logic             [NumClients-1:0] slot_inc;
  logic             [NumClients-1:0] slot_dec;
  logic             [NumClients-1:0] shared_free;
  logic             [NumClients-1:0] shared_take;
  logic             [ SlotUsedW-1:0] shared_kept;
  logic             [ SlotUsedW-1:0] shared_kept_plus;
  logic                              shared_grant_take;
  irz_pkg::axi_ax_t                  ar_in;
  logic                              ar_in_ready;

  // arrivals
  logic                              r_valid_q;
  irz_pkg::axi_r_t                   r_q;
  logic             [       IdW-1:0] r_id;
  logic             [     SlotW-1:0] r_slot;
  logic                              r_id_in_range;
  logic                              r_known;
  logic             [     BeatW-1:0] r_beat;
  logic                              r_at_len;
  logic                              r_proto;
  logic                              r_fail;
  logic                              r_done;
  logic                              r_keep;
  logic                              land_valid_q;
  logic             [       IdW-1:0] land_id_q;
  logic                              err_now;
  logic                              err_pending_q;
  logic                              err_unknown_q;
  logic             [     AddrW-1:0] err_addr;

  // returns
  logic             [  NumBanks-1:0] bank_req_any;
  logic             [NumClients-1:0] bank_grant        [  NumBanks];
  logic             [   ClientW-1:0] bank_client       [  NumBanks];
  logic             [     SlotW-1:0] bank_slot         [  NumBanks];
  logic             [  NumBanks-1:0] free_valid;

  assign done_o = done_q;
  assign fail_o = fail_q;

  // free id and free slot search
  always_comb begin
    id_first_found = 1'b0;
    id_first = '0;
    id_next_found = 1'b0;
    id_next = '0;
    for (int i = NumIds - 1; i >= 0; i--) begin
      if (!id_busy_q[i]) begin
        id_first_found = 1'b1;
        id_first = IdW'(i);
        if (!(id_cand_valid_q && (id_cand_q == IdW'(i)))) begin
          id_next_found = 1'b1;
          id_next = IdW'(i);
        end
      end
    end
  end

  always_comb begin
    slot_first_found = 1'b0;
    slot_first = '0;
    slot_next_found = 1'b0;
    slot_next = '0;
    for (int i = NumSlots - 1; i >= 0; i--) begin
      if (!slot_busy_q[i]) begin
        slot_first_found = 1'b1;
        slot_first = SlotW'(i);
        if (!(slot_cand_valid_q && (slot_cand_q == SlotW'(i)))) begin
          slot_next_found = 1'b1;
          slot_next = SlotW'(i);
        end
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      id_cand_valid_q <= 1'b0;
      id_cand_q <= '0;
      slot_cand_valid_q <= 1'b0;
      slot_cand_q <= '0;
    end else begin
      if (issue) begin
        id_cand_valid_q <= id_next_found;
        id_cand_q <= id_next;
      end else if (!id_cand_valid_q) begin
        id_cand_valid_q <= id_first_found;
        id_cand_q <= id_first;
      end
      if (issue) begin
        slot_cand_valid_q <= slot_next_found;
        slot_cand_q <= slot_next;
      end else if (!slot_cand_valid_q) begin
        slot_cand_valid_q <= slot_first_found;
        slot_cand_q <= slot_first;
      end
    end
  end

  // issue arbitration
  for (genvar c = 0; c < NumClients; c++) begin : gen_quota
    localparam int unsigned Quota = irz_pkg::rd_quota(Cfg, c);
    localparam int unsigned Reserve = irz_pkg::rd_slot_reserve(Cfg, c);
    localparam int unsigned Cap = irz_pkg::rd_slot_cap(Cfg, c);

    if (Reserve > 0) begin : gen_reserve
      assign below_reserve[c] = (slot_used_q[c] < SlotUsedW'(Reserve));
    end else begin : gen_no_reserve
      assign below_reserve[c] = 1'b0;
    end

    assign quota_ok[c] = (id_used_q[c] < IdUsedW'(Quota));
    assign slot_ok[c] = (slot_used_q[c] < SlotUsedW'(Cap)) &&
        (below_reserve[c] || (shared_used_q < SlotUsedW'(SharedSlots)));
  end

  assign can_issue = id_cand_valid_q && slot_cand_valid_q && ar_in_ready && active_i && !kill_i;
  assign issue_req = (can_issue) ? (issue_valid_i & quota_ok & slot_ok) : '0;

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
  assign issue_slot_o = slot_cand_q;
  assign issue_id_o = id_cand_q;

  always_comb begin
    ar_in = '0;
    ar_in.id = irz_pkg::AxiIdW'(id_cand_q);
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

  // id and slot counts of each client
  for (genvar c = 0; c < NumClients; c++) begin : gen_used
    localparam int unsigned Reserve = irz_pkg::rd_slot_reserve(Cfg, c);

    logic id_dec;

    assign slot_inc[c] = issue && (issue_client == ClientW'(c));

    // a bank grants only the owner of the slot it returns, so the grant replaces an owner lookup
    always_comb begin
      slot_dec[c] = 1'b0;
      for (int b = 0; b < NumBanks; b++) begin
        if (bank_grant[b][c] && fetch_last_i[c]) begin
          slot_dec[c] = 1'b1;
        end
      end
    end

    // slots past the reserve are drawn from the shared pool. a client that issues and frees in the
    // same cycle keeps its count, and its grant adds back the slot it would have returned.
    assign shared_free[c] = slot_dec[c] && (slot_used_q[c] > SlotUsedW'(Reserve));
    assign shared_take[c] = (slot_dec[c]) ? shared_free[c] : !below_reserve[c];

    // the owner of a landed id is looked up one cycle after its last beat, off the beat path
    assign id_dec = land_valid_q && (owner_q[land_id_q] == ClientW'(c));

    // discarded bursts never return their counts, because the counts are cleared while kill is high
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        id_used_q[c]   <= '0;
        slot_used_q[c] <= '0;
      end else if (kill_i) begin
        id_used_q[c]   <= '0;
        slot_used_q[c] <= '0;
      end else begin
        id_used_q[c]   <= id_used_q[c] + IdUsedW'(slot_inc[c]) - IdUsedW'(id_dec);
        slot_used_q[c] <= slot_used_q[c] + SlotUsedW'(slot_inc[c]) - SlotUsedW'(slot_dec[c]);
      end
    end
  end

  // the issue grant settles late, so both sums are formed ahead of it and the grant only selects
  assign shared_kept = shared_used_q - SlotUsedW'($countones(shared_free));
  assign shared_kept_plus = shared_used_q + 1'b1 - SlotUsedW'($countones(shared_free));
  assign shared_grant_take = |(issue_grant & shared_take);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      shared_used_q <= '0;
    end else if (kill_i) begin
      shared_used_q <= '0;
    end else begin
      shared_used_q <= (shared_grant_take) ? shared_kept_plus : shared_kept;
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
  assign r_known  = r_valid_q && r_id_in_range && id_busy_q[r_id];
  assign r_slot   = slot_of_q[r_id];
  assign r_beat   = count_q[r_id];
  assign r_at_len = (r_beat == len_q[r_id]);
  assign r_proto  = (r_q.last != r_at_len);
  assign r_fail   = r_q.resp[1] || r_proto;
  assign r_done   = r_known && (r_q.last || r_at_len);
  assign r_keep   = r_known && !discard_q[r_id] && !kill_i;

  // the id is free again after its last beat, its slot waits for the client
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      land_valid_q <= 1'b0;
      land_id_q <= '0;
    end else begin
      land_valid_q <= r_done && r_keep;
      land_id_q <= r_id;
    end
  end

  // first error of a kept burst
  assign err_now = r_valid_q && !kill_i &&
      (!(r_id_in_range && id_busy_q[r_id]) || (r_fail && !discard_q[r_id] && !id_fail_q[r_id]));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      err_pending_q <= 1'b0;
      err_unknown_q <= 1'b0;
    end else begin
      err_pending_q <= err_now;
      err_unknown_q <= !(r_id_in_range && id_busy_q[r_id]);
    end
  end

  // stored as a full address with a zero offset so the ram tiles onto 64-bit regfiles
  irz_ram_1r1w #(
      .Width(AddrW),
      .Depth(NumIds)
  ) u_addr_ram (
      .clk_i  (clk_i),
      .we_i   (issue),
      .waddr_i(id_cand_q),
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
    assign bank_slot[b] = fetch_slot_i[bank_client[b]];
    assign free_valid[b] = bank_req_any[b] && fetch_last_i[bank_client[b]];

    irz_ram_1r1w #(
        .Width(irz_pkg::AxiDataW),
        .Depth(NumSlots)
    ) u_rob (
        .clk_i  (clk_i),
        .we_i   (r_keep && (r_beat == BeatW'(b))),
        .waddr_i(r_slot),
        .wdata_i(r_q.data),
        .re_i   (bank_req_any[b]),
        .raddr_i(bank_slot[b]),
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
    id_busy_d = id_busy_q;
    discard_d = discard_q;
    id_fail_d = id_fail_q;
    count_d = count_q;
    len_d = len_q;
    slot_of_d = slot_of_q;
    owner_d = owner_q;

    if (r_known) begin
      count_d[r_id] = r_beat + 1'b1;
      if (r_fail) begin
        id_fail_d[r_id] = 1'b1;
      end
      if (r_done) begin
        id_busy_d[r_id] = 1'b0;
        discard_d[r_id] = 1'b0;
      end
    end

    if (issue) begin
      id_busy_d[id_cand_q] = 1'b1;
      discard_d[id_cand_q] = 1'b0;
      id_fail_d[id_cand_q] = 1'b0;
      count_d[id_cand_q] = '0;
      len_d[id_cand_q] = issue_req_i[issue_client].len;
      slot_of_d[id_cand_q] = slot_cand_q;
      owner_d[id_cand_q] = issue_client;
    end

    // kill marks every id still owed by the memory for discard. each is freed by its last beat,
    // so no id is reused while beats are owed on it.
    if (kill_i) begin
      discard_d = id_busy_d;
    end
  end

  // slot table next state
  always_comb begin
    slot_busy_d = slot_busy_q;
    done_d = done_q;
    fail_d = fail_q;

    if (r_keep) begin
      if (r_fail) begin
        fail_d[r_slot] = 1'b1;
      end
      if (r_done) begin
        done_d[r_slot] = 1'b1;
      end
    end

    for (int b = 0; b < NumBanks; b++) begin
      if (free_valid[b]) begin
        slot_busy_d[bank_slot[b]] = 1'b0;
      end
    end

    if (issue) begin
      slot_busy_d[slot_cand_q] = 1'b1;
      done_d[slot_cand_q] = 1'b0;
      fail_d[slot_cand_q] = 1'b0;
    end

    // a discarded id never writes its slot, so kill frees every slot at once
    if (kill_i) begin
      slot_busy_d = '0;
      done_d = '0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      id_busy_q <= '0;
      discard_q <= '0;
      id_fail_q <= '0;
      slot_busy_q <= '0;
      done_q <= '0;
      fail_q <= '0;
    end else begin
      id_busy_q <= id_busy_d;
      discard_q <= discard_d;
      id_fail_q <= id_fail_d;
      slot_busy_q <= slot_busy_d;
      done_q <= done_d;
      fail_q <= fail_d;
    end
  end

  // burst fields are written at allocation and read only while the id is busy.
  always_ff @(posedge clk_i) begin
    count_q   <= count_d;
    len_q     <= len_d;
    slot_of_q <= slot_of_d;
    owner_q   <= owner_d;
  end

  assign busy_o = (|id_busy_q) || (|slot_busy_q) || r_valid_q || land_valid_q || err_pending_q;

`ifndef SYNTHESIS
  logic [ClientW-1:0] slot_owner_q[NumSlots];
  logic [  BeatW-1:0] slot_len_q  [NumSlots];

  always_ff @(posedge clk_i) begin
    if (issue) begin
      slot_owner_q[slot_cand_q] <= issue_client;
      slot_len_q[slot_cand_q]   <= issue_req_i[issue_client].len;
    end
  end

  function automatic int unsigned kept_ids_of(logic [ClientW-1:0] client);
    int unsigned n = 0;
    for (int i = 0; i < NumIds; i++) begin
      if (id_busy_q[i] && !discard_q[i] && (owner_q[i] == client)) begin
        n++;
      end
    end
    if (land_valid_q && (owner_q[land_id_q] == client)) begin
      n++;
    end
    return n;
  endfunction

  function automatic int unsigned slots_of(logic [ClientW-1:0] client);
    int unsigned n = 0;
    for (int i = 0; i < NumSlots; i++) begin
      if (slot_busy_q[i] && (slot_owner_q[i] == client)) begin
        n++;
      end
    end
    return n;
  endfunction

  function automatic int unsigned shared_slots_held();
    int unsigned n = 0;
    for (int c = 0; c < NumClients; c++) begin
      if (int'(slot_used_q[c]) > int'(irz_pkg::rd_slot_reserve(Cfg, c))) begin
        n += int'(slot_used_q[c]) - int'(irz_pkg::rd_slot_reserve(Cfg, c));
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
    @(posedge clk_i) disable iff (!rst_ni) issue |-> !id_busy_q[id_cand_q] && !slot_busy_q[slot_cand_q];
  endproperty
  assert property (p_issue_free_id);

  property p_cand_free;
    @(posedge clk_i) disable iff (!rst_ni)
    (!id_cand_valid_q || !id_busy_q[id_cand_q]) && (!slot_cand_valid_q || !slot_busy_q[slot_cand_q]);
  endproperty
  assert property (p_cand_free);

  property p_no_issue_in_kill;
    @(posedge clk_i) disable iff (!rst_ni) kill_i |-> !issue;
  endproperty
  assert property (p_no_issue_in_kill);

  property p_r_known_id;
    @(posedge clk_i) disable iff (!rst_ni) r_valid_q |-> r_id_in_range && id_busy_q[r_id];
  endproperty
  assert property (p_r_known_id);

  property p_r_last_matches_len;
    @(posedge clk_i) disable iff (!rst_ni) r_known |-> (r_q.last == r_at_len);
  endproperty
  assert property (p_r_last_matches_len);

  // a kept id owns a slot that is busy and not yet complete
  property p_kept_id_slot;
    @(posedge clk_i) disable iff (!rst_ni)
    r_known && !discard_q[r_id] |-> slot_busy_q[r_slot] && !done_q[r_slot];
  endproperty
  assert property (p_kept_id_slot);

  for (genvar b = 0; b < NumBanks; b++) begin : gen_bank_check
    property p_fetch_done_and_owned;
      @(posedge clk_i) disable iff (!rst_ni)
      bank_req_any[b] |-> slot_busy_q[bank_slot[b]] && done_q[bank_slot[b]] &&
          (slot_owner_q[bank_slot[b]] == bank_client[b]);
    endproperty
    assert property (p_fetch_done_and_owned);

    property p_fetch_last_at_len;
      @(posedge clk_i) disable iff (!rst_ni)
      bank_req_any[b] |-> fetch_last_i[bank_client[b]] == (BeatW'(b) == slot_len_q[bank_slot[b]]);
    endproperty
    assert property (p_fetch_last_at_len);

    if (b > 0) begin : gen_len_check
      property p_fetch_within_len;
        @(posedge clk_i) disable iff (!rst_ni)
        bank_req_any[b] |-> slot_len_q[bank_slot[b]] >= BeatW'(b);
      endproperty
      assert property (p_fetch_within_len);
    end
  end

  for (genvar c = 0; c < NumClients; c++) begin : gen_client_check
    localparam int unsigned Quota = irz_pkg::rd_quota(Cfg, c);
    localparam int unsigned Cap = irz_pkg::rd_slot_cap(Cfg, c);

    property p_quota_kept;
      @(posedge clk_i) disable iff (!rst_ni)
      (id_used_q[c] <= IdUsedW'(Quota)) && (slot_used_q[c] <= SlotUsedW'(Cap));
    endproperty
    assert property (p_quota_kept);

    property p_quota_counts_ids;
      @(posedge clk_i) disable iff (!rst_ni) id_used_q[c] == IdUsedW'(kept_ids_of(
          ClientW'(c)
      ));
    endproperty
    assert property (p_quota_counts_ids);

    property p_slot_count;
      @(posedge clk_i) disable iff (!rst_ni) slot_used_q[c] == SlotUsedW'(slots_of(
          ClientW'(c)
      ));
    endproperty
    assert property (p_slot_count);
  end

  property p_shared_count;
    @(posedge clk_i) disable iff (!rst_ni)
    (shared_used_q == SlotUsedW'(shared_slots_held())) && (shared_used_q <= SlotUsedW'(SharedSlots));
  endproperty
  assert property (p_shared_count);

  property p_count_below_len;
    @(posedge clk_i) disable iff (!rst_ni) r_known |-> r_beat <= len_q[r_id];
  endproperty
  assert property (p_count_below_len);

  property p_discard_only_busy;
    @(posedge clk_i) disable iff (!rst_ni) (discard_q & ~id_busy_q) == '0;
  endproperty
  assert property (p_discard_only_busy);

  property p_kill_discards_all;
    @(posedge clk_i) disable iff (!rst_ni) $past(
        kill_i
    ) |-> (discard_q == id_busy_q) && (slot_busy_q == '0);
  endproperty
  assert property (p_kill_discards_all);
`endif

endmodule
