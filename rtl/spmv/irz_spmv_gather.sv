module irz_spmv_gather #(
    parameter irz_pkg::irz_cfg_t Cfg = irz_pkg::IrzDefaultCfg,
    localparam int unsigned NumPorts = Cfg.NumUnits,
    localparam int unsigned SlotW = $clog2(Cfg.GatherLines)
) (
    input  logic                                       clk_i,
    input  logic                                       rst_ni,
    input  logic                                       clear_i,
    /* verilator lint_off UNUSEDSIGNAL */
    input  irz_pkg::irz_cmd_t                          cmd_i,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic                                       busy_o,
    // tag lookups, one per unit
    input  logic                 [       NumPorts-1:0] look_valid_i,
    input  logic                 [               31:0] look_line_i   [NumPorts],
    output logic                 [       NumPorts-1:0] look_grant_o,
    output logic                 [          SlotW-1:0] look_slot_o   [NumPorts],
    // x reads, one per unit, data one cycle after the grant
    input  logic                 [       NumPorts-1:0] rd_valid_i,
    input  logic                 [          SlotW-1:0] rd_slot_i     [NumPorts],
    input  logic                 [                5:0] rd_off_i      [NumPorts],
    output logic                 [       NumPorts-1:0] rd_grant_o,
    output logic                 [          2*128-1:0] rd_data_o     [NumPorts],
    // line state
    output logic                 [Cfg.GatherLines-1:0] filled_o,
    output logic                                       fill_valid_o,
    output logic                 [          SlotW-1:0] fill_slot_o,
    // RdGather0 and RdGather1
    output logic                 [                1:0] rd_req_valid_o,
    input  logic                 [                1:0] rd_req_ready_i,
    output irz_pkg::irz_rd_req_t                       rd_req_o      [       2],
    input  logic                 [                1:0] rd_rsp_valid_i,
    output logic                 [                1:0] rd_rsp_ready_o,
    input  irz_pkg::irz_rd_rsp_t                       rd_rsp_i      [       2]
);

  import irz_pkg::*;

  localparam int unsigned Lines = Cfg.GatherLines;
  localparam int unsigned Ways = 8;
  localparam int unsigned WayW = $clog2(Ways);
  localparam int unsigned Sets = Lines / Ways;
  localparam int unsigned SetW = $clog2(Sets);
  localparam int unsigned TagW = 32 - SetW;
  localparam int unsigned NumBanks = 16;
  localparam int unsigned BankW = 128;
  localparam int unsigned BankDepth = Lines / 4;
  localparam int unsigned RowW = $clog2(BankDepth);
  localparam int unsigned PortW = $clog2(NumPorts);
  localparam int unsigned GroupSets = (Sets >= 32) ? 16 : Sets / 2;
  localparam int unsigned NumGroups = Sets / GroupSets;
  localparam int unsigned GroupW = $clog2(NumGroups);
  localparam int unsigned GroupLines = GroupSets * Ways;
  localparam int unsigned MemberW = $clog2(GroupSets);
  localparam int unsigned GroupLineW = $clog2(GroupLines);
  localparam int unsigned FillDepth = 4;
  localparam int unsigned FillTags = 16;

  typedef struct packed {
    logic [SlotW-1:0] slot;
    logic [31:0]      line;
  } fill_t;

  typedef struct packed {
    logic [Ways-1:0][TagW-1:0] tags;
    logic [Ways-1:0]           valid;
    logic [Ways-1:0]           unpinned;
    logic [Ways-1:0][Ways-1:0] older;
  } set_t;

  if (Sets < 4) begin : gen_sets_check
    $error("irz_spmv_gather: GatherLines must be at least 32");
  end

  logic        [              Lines-1:0]               valid;
  logic        [              Lines-1:0]               filled;
  logic        [              Lines-1:0]               unpinned;
  logic        [               Ways-1:0][    TagW-1:0] group_tags     [NumGroups] [NumPorts];
  logic        [               Ways-1:0]               group_valid    [NumGroups] [NumPorts];
  logic        [               Ways-1:0]               group_unpinned [NumGroups] [NumPorts];
  logic        [               Ways-1:0][    Ways-1:0] group_older    [NumGroups] [NumPorts];
  logic        [              PortW-1:0]               rot_q;

  // lookup of each port
  logic        [               SetW-1:0]               look_set       [ NumPorts];
  logic        [               TagW-1:0]               look_tag       [ NumPorts];
  logic        [           NumPorts-1:0]               look_hit;
  logic        [               WayW-1:0]               hit_way        [ NumPorts];
  logic        [           NumPorts-1:0]               victim_found;
  logic        [               WayW-1:0]               victim         [ NumPorts];
  logic        [           NumPorts-1:0][NumPorts-1:0] ahead;
  logic        [           NumPorts-1:0]               blocked;
  logic        [           NumPorts-1:0]               alloc_want;

  // grants of the previous cycle, written to the directory in this one
  logic        [           NumPorts-1:0]               grant_q;
  logic        [           NumPorts-1:0]               alloc_q;
  logic        [              SlotW-1:0]               slot_q         [ NumPorts];
  logic        [              SlotW-1:0]               alloc_slot_q;
  logic        [               TagW-1:0]               alloc_tag_q;
  logic        [               SetW-1:0]               alloc_set_q;
  logic        [               WayW-1:0]               alloc_way_q;

  // lookup results
  logic        [           NumPorts-1:0]               grant;
  logic        [           NumPorts-1:0]               alloc;
  logic        [              SlotW-1:0]               slot           [ NumPorts];
  logic                                                fill_push;
  fill_t                                               fill_push_data;
  logic                                                fill_in_ready;
  logic                                                fill_valid;
  fill_t                                               fill_head;
  /* verilator lint_off UNUSEDSIGNAL */
  logic        [$clog2(FillDepth+1)-1:0]               fill_count;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                                                fill_issue;
  logic        [                    1:0]               req_valid_q;
  irz_rd_req_t                                         req_q          [        2];
  logic        [                    1:0]               tag_in_ready;
  logic        [                    1:0]               tag_valid;
  logic        [              SlotW-1:0]               tag_slot       [        2];
  logic        [                    1:0]               chan_free;
  logic                                                chan_sel;
  logic                                                next_chan_q;
  logic        [                    1:0]               rsp_take;
  logic                                                rd_wide_q;
  logic                                                write_chan;
  logic        [           NumBanks-1:0]               bank_req;
  logic        [           NumBanks-1:0]               bank_we;
  logic        [               RowW-1:0]               bank_row       [ NumBanks];
  logic        [              BankW-1:0]               bank_wdata     [ NumBanks];
  logic        [              BankW-1:0]               bank_rdata     [ NumBanks];
  logic        [           NumPorts-1:0]               rd_grant;
  logic        [                    3:0]               lo_bank        [ NumPorts];
  logic        [                    3:0]               hi_bank        [ NumPorts];
  logic        [                    3:0]               lo_bank_q      [ NumPorts];
  logic        [                    3:0]               hi_bank_q      [ NumPorts];

  // directory events and lookups split by group
  logic        [           NumPorts-1:0]               group_grant    [NumGroups];
  logic        [          NumGroups-1:0]               group_alloc;
  logic        [           NumPorts-1:0]               group_rd       [NumGroups];
  logic        [          NumGroups-1:0]               group_fill;
  logic        [           NumPorts-1:0]               group_look     [NumGroups];
  logic        [         GroupLineW-1:0]               grant_line     [ NumPorts];
  logic        [         GroupLineW-1:0]               rd_line        [ NumPorts];
  logic        [            MemberW-1:0]               look_member    [ NumPorts];

  // tag compare and victim of each port, independent of the priority
  for (genvar p = 0; p < NumPorts; p++) begin : gen_look
    set_t                      set_row;
    logic [Ways-1:0]           hit;
    logic [Ways-1:0]           cand;
    logic [Ways-1:0]           alloc_way;
    logic [Ways-1:0]           touched;
    logic [Ways-1:0][Ways-1:0] older;
    logic                      alloc_tag_hit;

    assign look_set[p] = look_line_i[p][SetW-1:0];
    assign look_tag[p] = look_line_i[p][31:SetW];
    assign look_hit[p] = |hit;

    // each group returns its selected set or zero
    always_comb begin
      set_row = '0;
      for (int g = 0; g < NumGroups; g++) begin
        set_row.tags = set_row.tags | group_tags[g][p];
        set_row.valid = set_row.valid | group_valid[g][p];
        set_row.unpinned = set_row.unpinned | group_unpinned[g][p];
        set_row.older = set_row.older | group_older[g][p];
      end
    end

    // The grants of the previous cycle are not yet in the directory flops, so their tag and
    // recency are laid over the set as it is read.
    always_comb begin
      alloc_way = '0;
      touched   = '0;
      if ((alloc_q != '0) && (alloc_set_q == look_set[p])) begin
        alloc_way[alloc_way_q] = 1'b1;
      end
      for (int q = 0; q < NumPorts; q++) begin
        if (grant_q[q] && (slot_q[q][SlotW-1:WayW] == look_set[p])) begin
          touched[slot_q[q][WayW-1:0]] = 1'b1;
        end
      end
    end

    assign alloc_tag_hit = (alloc_tag_q == look_tag[p]);

    always_comb begin
      hit_way[p] = '0;
      for (int w = 0; w < Ways; w++) begin
        hit[w] = set_row.valid[w] &&
            (alloc_way[w] ? alloc_tag_hit : (set_row.tags[w] == look_tag[p]));
        if (hit[w]) begin
          hit_way[p] = WayW'(w);
        end
      end
    end

    always_comb begin
      for (int w = 0; w < Ways; w++) begin
        for (int v = 0; v < Ways; v++) begin
          if (touched[w]) begin
            older[w][v] = 1'b0;
          end else if (touched[v]) begin
            older[w][v] = 1'b1;
          end else begin
            older[w][v] = set_row.older[w][v];
          end
        end
      end
    end

    assign cand = (&set_row.valid) ? set_row.unpinned : ~set_row.valid;

    // the oldest candidate
    always_comb begin
      victim[p] = '0;
      victim_found[p] = 1'b0;
      for (int w = 0; w < Ways; w++) begin
        logic oldest;
        oldest = cand[w];
        for (int v = 0; v < Ways; v++) begin
          if ((v != w) && cand[v] && !older[w][v]) begin
            oldest = 1'b0;
          end
        end
        if (oldest) begin
          victim[p] = WayW'(w);
          victim_found[p] = 1'b1;
        end
      end
    end
  end

  // Ports are served in rotating priority. A port loses to an earlier valid port on the same set,
  // and only the first port that misses with a victim allocates.
  always_comb begin
    for (int p = 0; p < NumPorts; p++) begin
      for (int q = 0; q < NumPorts; q++) begin
        ahead[q][p] = (PortW'(q) - rot_q) < (PortW'(p) - rot_q);
      end
    end
  end

  always_comb begin
    for (int p = 0; p < NumPorts; p++) begin
      blocked[p] = 1'b0;
      for (int q = 0; q < NumPorts; q++) begin
        if (ahead[q][p] && look_valid_i[q] && (look_set[q] == look_set[p])) begin
          blocked[p] = 1'b1;
        end
      end
      alloc_want[p] = look_valid_i[p] && !blocked[p] && !look_hit[p] && victim_found[p] &&
          fill_in_ready;
    end
  end

  always_comb begin
    fill_push = 1'b0;
    fill_push_data = '0;
    for (int p = 0; p < NumPorts; p++) begin
      alloc[p] = alloc_want[p];
      for (int q = 0; q < NumPorts; q++) begin
        if (ahead[q][p] && alloc_want[q]) begin
          alloc[p] = 1'b0;
        end
      end
      grant[p] = look_valid_i[p] && !blocked[p] && (look_hit[p] || alloc[p]);
      slot[p]  = '0;
      if (grant[p]) begin
        slot[p] = {look_set[p], look_hit[p] ? hit_way[p] : victim[p]};
      end
      if (alloc[p]) begin
        fill_push = 1'b1;
        fill_push_data = fill_push_data | fill_t'{
            slot: {look_set[p], victim[p]},
            line: look_line_i[p]
        };
      end
    end
  end

  assign look_grant_o = grant & ~{NumPorts{clear_i}};
  assign look_slot_o  = slot;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rot_q <= '0;
    end else if (!clear_i) begin
      rot_q <= rot_q + 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      grant_q <= '0;
      alloc_q <= '0;
    end else if (clear_i) begin
      grant_q <= '0;
      alloc_q <= '0;
    end else begin
      grant_q <= grant;
      alloc_q <= alloc;
    end
  end

  always_ff @(posedge clk_i) begin
    slot_q <= slot;
    alloc_tag_q <= fill_push_data.line[31:SetW];
    alloc_slot_q <= fill_push_data.slot;
  end

  assign alloc_set_q = alloc_slot_q[SlotW-1:WayW];
  assign alloc_way_q = alloc_slot_q[WayW-1:0];

  // Sets are built in groups of their own, so each group and set is mapped as a module of its
  // own and the lookup or-tree is split between the groups and this level. Each group registers
  // its own copy of the events that fall in it, so no flop drives the sets of more than one group.
  always_comb begin
    for (int p = 0; p < NumPorts; p++) begin
      grant_line[p]  = slot[p][GroupLineW-1:0];
      rd_line[p]     = rd_slot_i[p][GroupLineW-1:0];
      look_member[p] = look_set[p][MemberW-1:0];
    end
    for (int g = 0; g < NumGroups; g++) begin
      for (int p = 0; p < NumPorts; p++) begin
        group_grant[g][p] = grant[p] && !clear_i && (slot[p][SlotW-1:GroupLineW] == GroupW'(g));
        group_rd[g][p] = rd_grant[p] && (rd_slot_i[p][SlotW-1:GroupLineW] == GroupW'(g));
        group_look[g][p] = (look_set[p][SetW-1:MemberW] == GroupW'(g));
      end
      group_alloc[g] = fill_push && !clear_i &&
          (fill_push_data.slot[SlotW-1:GroupLineW] == GroupW'(g));
      group_fill[g] = fill_valid_o && (fill_slot_o[SlotW-1:GroupLineW] == GroupW'(g));
    end
  end

  for (genvar g = 0; g < NumGroups; g++) begin : gen_group
    irz_spmv_gather_group #(
        .Cfg      (Cfg),
        .Ways     (Ways),
        .GroupSets(GroupSets)
    ) u_group (
        .clk_i          (clk_i),
        .rst_ni         (rst_ni),
        .clear_i        (clear_i),
        .grant_i        (group_grant[g]),
        .grant_line_i   (grant_line),
        .alloc_i        (group_alloc[g]),
        .alloc_line_i   (fill_push_data.slot[GroupLineW-1:0]),
        .alloc_tag_i    (fill_push_data.line[31:SetW]),
        .rd_i           (group_rd[g]),
        .rd_line_i      (rd_line),
        .fill_i         (group_fill[g]),
        .fill_line_i    (fill_slot_o[GroupLineW-1:0]),
        .look_sel_i     (group_look[g]),
        .look_member_i  (look_member),
        .look_tags_o    (group_tags[g]),
        .look_valid_o   (group_valid[g]),
        .look_unpinned_o(group_unpinned[g]),
        .look_older_o   (group_older[g]),
        .valid_o        (valid[g*GroupLines+:GroupLines]),
        .filled_o       (filled[g*GroupLines+:GroupLines]),
        .unpinned_o     (unpinned[g*GroupLines+:GroupLines])
    );
  end

  assign filled_o = filled;

  // fill requests
  irz_fifo #(
      .T    (fill_t),
      .Depth(FillDepth)
  ) u_fill_queue (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (clear_i),
      .in_valid_i (fill_push && !clear_i),
      .in_ready_o (fill_in_ready),
      .in_data_i  (fill_push_data),
      .out_valid_o(fill_valid),
      .out_ready_i(fill_issue),
      .out_data_o (fill_head),
      .count_o    (fill_count)
  );


  // alternate the two channels
  for (genvar c = 0; c < 2; c++) begin : gen_chan
    /* verilator lint_off UNUSEDSIGNAL */
    logic [$clog2(FillTags+1)-1:0] tag_count;
    /* verilator lint_on UNUSEDSIGNAL */

    assign chan_free[c] = (!req_valid_q[c] || rd_req_ready_i[c]) && tag_in_ready[c];

    irz_fifo_ram #(
        .T    (logic [SlotW-1:0]),
        .Depth(FillTags)
    ) u_tags (
        .clk_i      (clk_i),
        .rst_ni     (rst_ni),
        .flush_i    (clear_i),
        .in_valid_i (fill_issue && (chan_sel == c[0])),
        .in_ready_o (tag_in_ready[c]),
        .in_data_i  (fill_head.slot),
        .out_valid_o(tag_valid[c]),
        .out_ready_i(rsp_take[c]),
        .out_data_o (tag_slot[c]),
        .count_o    (tag_count)
    );

    assign rd_req_valid_o[c] = req_valid_q[c];
    assign rd_req_o[c] = req_q[c];
  end

  assign chan_sel   = chan_free[next_chan_q] ? next_chan_q : !next_chan_q;
  assign fill_issue = fill_valid && (|chan_free) && !clear_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      req_valid_q <= '0;
      next_chan_q <= 1'b0;
      for (int c = 0; c < 2; c++) begin
        req_q[c] <= '0;
      end
    end else if (clear_i) begin
      req_valid_q <= '0;
    end else begin
      for (int c = 0; c < 2; c++) begin
        if (fill_issue && (chan_sel == c[0])) begin
          req_valid_q[c] <= 1'b1;
          req_q[c] <= '{addr: desc_x(cmd_i.desc) + {26'd0, fill_head.line, 6'd0}, len: 2'd0};
        end else if (rd_req_ready_i[c]) begin
          req_valid_q[c] <= 1'b0;
        end
      end
      if (fill_issue) begin
        next_chan_q <= !chan_sel;
      end
    end
  end

  // fp64 reads take two banks
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rd_wide_q <= 1'b0;
    end else if (clear_i) begin
      rd_wide_q <= (irz_dtype_e'(cmd_i.desc.dtype) == TypeFp64);
    end
  end

  // one fill write per cycle, ahead of every read
  assign write_chan = rd_rsp_valid_i[0] ? 1'b0 : 1'b1;
  assign rsp_take[0] = rd_rsp_valid_i[0] && !clear_i;
  assign rsp_take[1] = rd_rsp_valid_i[1] && !rd_rsp_valid_i[0] && !clear_i;
  assign rd_rsp_ready_o = {!rd_rsp_valid_i[0] || clear_i, 1'b1};
  assign fill_valid_o = |rsp_take;
  assign fill_slot_o = tag_slot[write_chan];

  // data banks

  // slot {set, way}: the two low set bits pick the bank group
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic logic [RowW-1:0] row_of(logic [SlotW-1:0] slot_bits);
    return {slot_bits[SlotW-1:WayW+2], slot_bits[WayW-1:0]};
  endfunction

  function automatic logic [1:0] group_of(logic [SlotW-1:0] slot_bits);
    return slot_bits[WayW+1:WayW];
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  always_comb begin
    for (int p = 0; p < NumPorts; p++) begin
      lo_bank[p] = {group_of(rd_slot_i[p]), rd_off_i[p][5:4]};
      hi_bank[p] = {group_of(rd_slot_i[p]), rd_off_i[p][5:4] | 2'(rd_wide_q)};
    end
  end

  always_comb begin
    logic [NumBanks-1:0] used;
    logic [         3:0] fill_bank;
    logic [   PortW-1:0] port;
    bank_req = '0;
    bank_we = '0;
    rd_grant = '0;
    used = '0;
    fill_bank = '0;
    port = '0;
    for (int b = 0; b < NumBanks; b++) begin
      bank_row[b] = '0;
    end

    // Reads see the fill banks without the clear term, so the arbitration does not wait on the
    // bank enables, which drive the RAM pins. A clear blocks every read anyway.
    for (int j = 0; j < 4; j++) begin
      fill_bank = {group_of(fill_slot_o), 2'(j)};
      if (rd_rsp_valid_i != '0) begin
        used[fill_bank] = 1'b1;
      end
      if (fill_valid_o) begin
        bank_req[fill_bank] = 1'b1;
        bank_we[fill_bank]  = 1'b1;
        bank_row[fill_bank] = row_of(fill_slot_o);
      end
    end

    for (int i = 0; i < NumPorts; i++) begin
      port = rot_q + PortW'(i);
      if (rd_valid_i[port] && !used[lo_bank[port]] && !used[hi_bank[port]] && !clear_i) begin
        rd_grant[port] = 1'b1;
        used[lo_bank[port]] = 1'b1;
        used[hi_bank[port]] = 1'b1;
        bank_req[lo_bank[port]] = 1'b1;
        bank_req[hi_bank[port]] = 1'b1;
        bank_row[lo_bank[port]] = row_of(rd_slot_i[port]);
        bank_row[hi_bank[port]] = row_of(rd_slot_i[port]);
      end
    end
  end

  assign rd_grant_o = rd_grant;

  for (genvar b = 0; b < NumBanks; b++) begin : gen_bank
    assign bank_wdata[b] = rd_rsp_i[write_chan].data[BankW*(b%4)+:BankW];

    irz_ram_sp #(
        .Width(BankW),
        .Depth(BankDepth)
    ) u_bank (
        .clk_i  (clk_i),
        .req_i  (bank_req[b]),
        .we_i   (bank_we[b]),
        .addr_i (bank_row[b]),
        .wdata_i(bank_wdata[b]),
        .rdata_o(bank_rdata[b])
    );
  end

  always_ff @(posedge clk_i) begin
    for (int p = 0; p < NumPorts; p++) begin
      if (rd_grant[p]) begin
        lo_bank_q[p] <= lo_bank[p];
        hi_bank_q[p] <= hi_bank[p];
      end
    end
  end

  always_comb begin
    for (int p = 0; p < NumPorts; p++) begin
      rd_data_o[p] = {bank_rdata[hi_bank_q[p]], bank_rdata[lo_bank_q[p]]};
    end
  end

  assign busy_o = fill_valid || (|req_valid_q) || (|tag_valid);

`ifndef SYNTHESIS
  for (genvar p = 0; p < NumPorts; p++) begin : gen_port_checks
    property p_read_filled;
      @(posedge clk_i) disable iff (!rst_ni || clear_i)
      rd_valid_i[p] |-> valid[rd_slot_i[p]] && filled[rd_slot_i[p]];
    endproperty
    assert property (p_read_filled);

    property p_read_pinned;
      @(posedge clk_i) disable iff (!rst_ni || clear_i) rd_valid_i[p] |-> !unpinned[rd_slot_i[p]];
    endproperty
    assert property (p_read_pinned);
  end

  // the recency update relies on one grant per set
  for (genvar p = 0; p < NumPorts; p++) begin : gen_grant_checks
    for (genvar q = p + 1; q < NumPorts; q++) begin : gen_pair
      property p_one_grant_per_set;
        @(posedge clk_i) disable iff (!rst_ni)
        !(grant[p] && grant[q] && (look_set[p] == look_set[q]));
      endproperty
      assert property (p_one_grant_per_set);
    end
  end

  for (genvar c = 0; c < 2; c++) begin : gen_chan_checks
    property p_fill_rsp_expected;
      @(posedge clk_i) disable iff (!rst_ni || clear_i) rd_rsp_valid_i[c] |-> tag_valid[c];
    endproperty
    assert property (p_fill_rsp_expected);
  end

  property p_fill_unpinned_victim;
    @(posedge clk_i) disable iff (!rst_ni || clear_i) fill_push |-> unpinned[fill_push_data.slot];
  endproperty
  assert property (p_fill_unpinned_victim);
`endif

endmodule
