module irz_spmv_gather_group #(
    parameter irz_pkg::irz_cfg_t Cfg = irz_pkg::IrzDefaultCfg,
    parameter int unsigned Ways = 8,
    parameter int unsigned GroupSets = 16,
    localparam int unsigned NumPorts = Cfg.NumUnits,
    localparam int unsigned WayW = $clog2(Ways),
    localparam int unsigned SlotW = $clog2(Cfg.GatherLines),
    localparam int unsigned SetW = SlotW - WayW,
    localparam int unsigned TagW = 32 - SetW,
    localparam int unsigned MemberW = $clog2(GroupSets),
    localparam int unsigned GroupLines = GroupSets * Ways,
    localparam int unsigned GroupLineW = $clog2(GroupLines)
) (
    input  logic                            clk_i,
    input  logic                            rst_ni,
    input  logic                            clear_i,
    // grants, reads and fills of this cycle that fall in the group, cleared during a clear
    input  logic [  NumPorts-1:0]           grant_i,
    input  logic [GroupLineW-1:0]           grant_line_i   [NumPorts],
    input  logic                            alloc_i,
    input  logic [GroupLineW-1:0]           alloc_line_i,
    input  logic [      TagW-1:0]           alloc_tag_i,
    input  logic [  NumPorts-1:0]           rd_i,
    input  logic [GroupLineW-1:0]           rd_line_i      [NumPorts],
    input  logic                            fill_i,
    input  logic [GroupLineW-1:0]           fill_line_i,
    // lookups on a set of the group
    input  logic [  NumPorts-1:0]           look_sel_i,
    input  logic [   MemberW-1:0]           look_member_i  [NumPorts],
    output logic [      Ways-1:0][TagW-1:0] look_tags_o    [NumPorts],
    output logic [      Ways-1:0]           look_valid_o   [NumPorts],
    output logic [      Ways-1:0]           look_unpinned_o[NumPorts],
    output logic [      Ways-1:0][Ways-1:0] look_older_o   [NumPorts],
    // line state
    output logic [GroupLines-1:0]           valid_o,
    output logic [GroupLines-1:0]           filled_o,
    output logic [GroupLines-1:0]           unpinned_o
);

  logic                            clear_q;
  logic [  NumPorts-1:0]           grant_q;
  logic [GroupLineW-1:0]           grant_line_q [ NumPorts];
  logic                            alloc_q;
  logic [GroupLineW-1:0]           alloc_line_q;
  logic [      TagW-1:0]           alloc_tag_q;
  logic [  NumPorts-1:0]           rd_q;
  logic [GroupLineW-1:0]           rd_line_q    [ NumPorts];
  logic                            fill_q;
  logic [GroupLineW-1:0]           fill_line_q;

  logic [      Ways-1:0]           grant_way    [GroupSets] [NumPorts];
  logic [      Ways-1:0]           alloc_way    [GroupSets];
  logic [      Ways-1:0]           rd_way       [GroupSets] [NumPorts];
  logic [      Ways-1:0]           fill_way     [GroupSets];
  logic [  NumPorts-1:0]           look_sel     [GroupSets];
  logic [      Ways-1:0][TagW-1:0] set_tags     [GroupSets] [NumPorts];
  logic [      Ways-1:0]           set_valid    [GroupSets] [NumPorts];
  logic [      Ways-1:0]           set_unpinned [GroupSets] [NumPorts];
  logic [      Ways-1:0][Ways-1:0] set_older    [GroupSets] [NumPorts];

  // The directory events are registered here, so each flop drives the sets of one group only.
  // The sets lay the registered events over their state, which keeps the lookups exact.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      clear_q <= 1'b0;
      grant_q <= '0;
      alloc_q <= 1'b0;
      rd_q    <= '0;
      fill_q  <= 1'b0;
    end else begin
      clear_q <= clear_i;
      grant_q <= grant_i;
      alloc_q <= alloc_i;
      rd_q    <= rd_i;
      fill_q  <= fill_i;
    end
  end

  always_ff @(posedge clk_i) begin
    grant_line_q <= grant_line_i;
    alloc_line_q <= alloc_line_i;
    alloc_tag_q  <= alloc_tag_i;
    rd_line_q    <= rd_line_i;
    fill_line_q  <= fill_line_i;
  end

  // set and way decode
  always_comb begin
    for (int s = 0; s < GroupSets; s++) begin
      for (int p = 0; p < NumPorts; p++) begin
        grant_way[s][p] = '0;
        rd_way[s][p] = '0;
        if (grant_q[p] && (grant_line_q[p][GroupLineW-1:WayW] == MemberW'(s))) begin
          grant_way[s][p][grant_line_q[p][WayW-1:0]] = 1'b1;
        end
        if (rd_q[p] && (rd_line_q[p][GroupLineW-1:WayW] == MemberW'(s))) begin
          rd_way[s][p][rd_line_q[p][WayW-1:0]] = 1'b1;
        end
        look_sel[s][p] = look_sel_i[p] && (look_member_i[p] == MemberW'(s));
      end
      alloc_way[s] = '0;
      fill_way[s]  = '0;
      if (alloc_q && (alloc_line_q[GroupLineW-1:WayW] == MemberW'(s))) begin
        alloc_way[s][alloc_line_q[WayW-1:0]] = 1'b1;
      end
      if (fill_q && (fill_line_q[GroupLineW-1:WayW] == MemberW'(s))) begin
        fill_way[s][fill_line_q[WayW-1:0]] = 1'b1;
      end
    end
  end

  for (genvar s = 0; s < GroupSets; s++) begin : gen_set
    irz_spmv_gather_set #(
        .Cfg (Cfg),
        .Ways(Ways)
    ) u_set (
        .clk_i          (clk_i),
        .rst_ni         (rst_ni),
        .clear_i        (clear_q),
        .grant_way_i    (grant_way[s]),
        .alloc_way_i    (alloc_way[s]),
        .alloc_tag_i    (alloc_tag_q),
        .rd_way_i       (rd_way[s]),
        .fill_way_i     (fill_way[s]),
        .look_sel_i     (look_sel[s]),
        .look_tags_o    (set_tags[s]),
        .look_valid_o   (set_valid[s]),
        .look_unpinned_o(set_unpinned[s]),
        .look_older_o   (set_older[s]),
        .valid_o        (valid_o[s*Ways+:Ways]),
        .filled_o       (filled_o[s*Ways+:Ways]),
        .unpinned_o     (unpinned_o[s*Ways+:Ways])
    );
  end

  // or of the selected sets
  always_comb begin
    for (int p = 0; p < NumPorts; p++) begin
      look_tags_o[p] = '0;
      look_valid_o[p] = '0;
      look_unpinned_o[p] = '0;
      look_older_o[p] = '0;
      for (int s = 0; s < GroupSets; s++) begin
        look_tags_o[p] = look_tags_o[p] | set_tags[s][p];
        look_valid_o[p] = look_valid_o[p] | set_valid[s][p];
        look_unpinned_o[p] = look_unpinned_o[p] | set_unpinned[s][p];
        look_older_o[p] = look_older_o[p] | set_older[s][p];
      end
    end
  end

`ifndef SYNTHESIS
  // events that meet a clear are dropped before they are registered
  property p_clear_drops_events;
    @(posedge clk_i) disable iff (!rst_ni)
    clear_q |-> !(|grant_q) && !alloc_q && !(|rd_q) && !fill_q;
  endproperty
  assert property (p_clear_drops_events);
`endif

endmodule
