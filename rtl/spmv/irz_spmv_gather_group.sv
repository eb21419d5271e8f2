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
    localparam int unsigned GroupW = SetW - MemberW,
    localparam int unsigned GroupLines = GroupSets * Ways
) (
    input  logic                            clk_i,
    input  logic                            rst_ni,
    input  logic                            clear_i,
    input  logic [    GroupW-1:0]           group_i,
    // grants of the previous cycle
    input  logic [  NumPorts-1:0]           grant_i,
    input  logic [     SlotW-1:0]           grant_slot_i   [NumPorts],
    input  logic                            alloc_i,
    input  logic [     SlotW-1:0]           alloc_slot_i,
    input  logic [      TagW-1:0]           alloc_tag_i,
    // reads and fills of this cycle
    input  logic [  NumPorts-1:0]           rd_grant_i,
    input  logic [     SlotW-1:0]           rd_slot_i      [NumPorts],
    input  logic                            fill_i,
    input  logic [     SlotW-1:0]           fill_slot_i,
    // the set of each lookup, zero unless it lies in this group
    input  logic [      SetW-1:0]           look_set_i     [NumPorts],
    output logic [      Ways-1:0][TagW-1:0] look_tags_o    [NumPorts],
    output logic [      Ways-1:0]           look_valid_o   [NumPorts],
    output logic [      Ways-1:0]           look_unpinned_o[NumPorts],
    output logic [      Ways-1:0][Ways-1:0] look_older_o   [NumPorts],
    // line state
    output logic [GroupLines-1:0]           valid_o,
    output logic [GroupLines-1:0]           filled_o,
    output logic [GroupLines-1:0]           unpinned_o
);

  logic [Ways-1:0][TagW-1:0] set_tags    [GroupSets][NumPorts];
  logic [Ways-1:0]           set_valid   [GroupSets][NumPorts];
  logic [Ways-1:0]           set_unpinned[GroupSets][NumPorts];
  logic [Ways-1:0][Ways-1:0] set_older   [GroupSets][NumPorts];

  for (genvar s = 0; s < GroupSets; s++) begin : gen_set
    irz_spmv_gather_set #(
        .Cfg (Cfg),
        .Ways(Ways)
    ) u_set (
        .clk_i          (clk_i),
        .rst_ni         (rst_ni),
        .clear_i        (clear_i),
        .set_i          ({group_i, MemberW'(s)}),
        .grant_i        (grant_i),
        .grant_slot_i   (grant_slot_i),
        .alloc_i        (alloc_i),
        .alloc_slot_i   (alloc_slot_i),
        .alloc_tag_i    (alloc_tag_i),
        .rd_grant_i     (rd_grant_i),
        .rd_slot_i      (rd_slot_i),
        .fill_i         (fill_i),
        .fill_slot_i    (fill_slot_i),
        .look_set_i     (look_set_i),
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

endmodule
