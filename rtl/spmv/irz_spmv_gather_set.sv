module irz_spmv_gather_set #(
    parameter irz_pkg::irz_cfg_t Cfg = irz_pkg::IrzDefaultCfg,
    parameter int unsigned Ways = 8,
    localparam int unsigned NumPorts = Cfg.NumUnits,
    localparam int unsigned WayW = $clog2(Ways),
    localparam int unsigned SlotW = $clog2(Cfg.GatherLines),
    localparam int unsigned SetW = SlotW - WayW,
    localparam int unsigned TagW = 32 - SetW
) (
    input  logic                          clk_i,
    input  logic                          rst_ni,
    input  logic                          clear_i,
    input  logic [    SetW-1:0]           set_i,
    // grants of the previous cycle
    input  logic [NumPorts-1:0]           grant_i,
    input  logic [   SlotW-1:0]           grant_slot_i   [NumPorts],
    input  logic                          alloc_i,
    input  logic [   SlotW-1:0]           alloc_slot_i,
    input  logic [    TagW-1:0]           alloc_tag_i,
    // reads and fills of this cycle
    input  logic [NumPorts-1:0]           rd_grant_i,
    input  logic [   SlotW-1:0]           rd_slot_i      [NumPorts],
    input  logic                          fill_i,
    input  logic [   SlotW-1:0]           fill_slot_i,
    // the set as each lookup sees it, zero unless the lookup is on this set
    input  logic [    SetW-1:0]           look_set_i     [NumPorts],
    output logic [    Ways-1:0][TagW-1:0] look_tags_o    [NumPorts],
    output logic [    Ways-1:0]           look_valid_o   [NumPorts],
    output logic [    Ways-1:0]           look_unpinned_o[NumPorts],
    output logic [    Ways-1:0][Ways-1:0] look_older_o   [NumPorts],
    // line state
    output logic [    Ways-1:0]           valid_o,
    output logic [    Ways-1:0]           filled_o,
    output logic [    Ways-1:0]           unpinned_o
);

  localparam int unsigned NumCtxAll = Cfg.NumUnits * Cfg.SpmvCtxPerUnit;
  localparam int unsigned PinW = $clog2(NumCtxAll * (2 * Cfg.Lookahead + 1) + 1);
  localparam int unsigned CountW = $clog2(NumPorts + 1);

  logic [NumPorts-1:0]           grant_here;
  logic [NumPorts-1:0]           rd_here;
  logic                          alloc_set;
  logic                          fill_set;
  logic [    Ways-1:0]           touched;
  logic [    Ways-1:0][TagW-1:0] tags;
  logic [    Ways-1:0][Ways-1:0] older_q;

  // accesses that fall in this set
  always_comb begin
    for (int p = 0; p < NumPorts; p++) begin
      grant_here[p] = grant_i[p] && (grant_slot_i[p][SlotW-1:WayW] == set_i);
      rd_here[p] = rd_grant_i[p] && (rd_slot_i[p][SlotW-1:WayW] == set_i);
    end
    alloc_set = alloc_i && (alloc_slot_i[SlotW-1:WayW] == set_i);
    fill_set  = fill_i && (fill_slot_i[SlotW-1:WayW] == set_i);
  end

  // lines of the set
  for (genvar w = 0; w < Ways; w++) begin : gen_way
    logic [  TagW-1:0] tag_q;
    logic              valid_q;
    logic              filled_q;
    logic [  PinW-1:0] pins_q;
    logic [CountW-1:0] up;
    logic [CountW-1:0] down;
    logic              alloc_here;
    logic              fill_here;

    always_comb begin
      up   = '0;
      down = '0;
      for (int p = 0; p < NumPorts; p++) begin
        if (grant_here[p] && (grant_slot_i[p][WayW-1:0] == WayW'(w))) begin
          up = up + 1'b1;
        end
        if (rd_here[p] && (rd_slot_i[p][WayW-1:0] == WayW'(w))) begin
          down = down + 1'b1;
        end
      end
      alloc_here = alloc_set && (alloc_slot_i[WayW-1:0] == WayW'(w));
      fill_here  = fill_set && (fill_slot_i[WayW-1:0] == WayW'(w));
    end

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        valid_q  <= 1'b0;
        filled_q <= 1'b0;
        pins_q   <= '0;
      end else if (clear_i) begin
        valid_q  <= 1'b0;
        filled_q <= 1'b0;
        pins_q   <= '0;
      end else begin
        if (alloc_here) begin
          valid_q  <= 1'b1;
          filled_q <= fill_here;
        end else if (fill_here) begin
          filled_q <= 1'b1;
        end
        pins_q <= pins_q + PinW'(up) - PinW'(down);
      end
    end

    // a tag is only compared while its line is valid, so it needs no reset
    always_ff @(posedge clk_i) begin
      if (alloc_here) begin
        tag_q <= alloc_tag_i;
      end
    end

    // the line as the lookups of this cycle see it, with the grants of the previous one
    assign valid_o[w]    = valid_q || alloc_here;
    assign filled_o[w]   = filled_q && !alloc_here;
    assign unpinned_o[w] = (pins_q == '0) && (up == '0);
    assign tags[w]       = tag_q;
  end

  // recency, touched by at most one port per cycle
  always_comb begin
    touched = '0;
    for (int p = 0; p < NumPorts; p++) begin
      if (grant_here[p]) begin
        touched[grant_slot_i[p][WayW-1:0]] = 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int w = 0; w < Ways; w++) begin
        for (int v = 0; v < Ways; v++) begin
          older_q[w][v] <= (w < v);
        end
      end
    end else begin
      for (int w = 0; w < Ways; w++) begin
        for (int v = 0; v < Ways; v++) begin
          if (v == w) begin
            older_q[w][v] <= 1'b0;
          end else if (touched[w]) begin
            older_q[w][v] <= 1'b0;
          end else if (touched[v]) begin
            older_q[w][v] <= 1'b1;
          end
        end
      end
    end
  end

  // read side of each lookup
  for (genvar p = 0; p < NumPorts; p++) begin : gen_look
    logic selected;

    assign selected = (look_set_i[p] == set_i);
    assign look_tags_o[p] = selected ? tags : '0;
    assign look_valid_o[p] = selected ? valid_o : '0;
    assign look_unpinned_o[p] = selected ? unpinned_o : '0;
    assign look_older_o[p] = selected ? older_q : '0;
  end

`ifndef SYNTHESIS
  for (genvar p = 0; p < NumPorts; p++) begin : gen_port_checks
    for (genvar q = p + 1; q < NumPorts; q++) begin : gen_pair
      property p_one_touch_per_set;
        @(posedge clk_i) disable iff (!rst_ni) !(grant_here[p] && grant_here[q]);
      endproperty
      assert property (p_one_touch_per_set);
    end
  end
`endif

endmodule
