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
    // clear of the previous cycle
    input  logic                          clear_i,
    // grants, reads and fills of the previous cycle, one-hot ways
    input  logic [    Ways-1:0]           grant_way_i    [NumPorts],
    input  logic [    Ways-1:0]           alloc_way_i,
    input  logic [    TagW-1:0]           alloc_tag_i,
    input  logic [    Ways-1:0]           rd_way_i       [NumPorts],
    input  logic [    Ways-1:0]           fill_way_i,
    // the set as each lookup sees it, zero unless the lookup is on this set
    input  logic [NumPorts-1:0]           look_sel_i,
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

  logic [Ways-1:0]           touched;
  logic [Ways-1:0][TagW-1:0] tags;
  logic [Ways-1:0][Ways-1:0] older_q;

  // lines of the set
  for (genvar w = 0; w < Ways; w++) begin : gen_way
    logic [  TagW-1:0] tag_q;
    logic              valid_q;
    logic              filled_q;
    logic [  PinW-1:0] pins_q;
    logic [CountW-1:0] up;
    logic [CountW-1:0] down;

    always_comb begin
      up   = '0;
      down = '0;
      for (int p = 0; p < NumPorts; p++) begin
        up   = up + CountW'(grant_way_i[p][w]);
        down = down + CountW'(rd_way_i[p][w]);
      end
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
        if (alloc_way_i[w]) begin
          valid_q  <= 1'b1;
          filled_q <= 1'b0;
        end else if (fill_way_i[w]) begin
          filled_q <= 1'b1;
        end
        pins_q <= pins_q + PinW'(up) - PinW'(down);
      end
    end

    // a tag is only compared while its line is valid, so it needs no reset
    always_ff @(posedge clk_i) begin
      if (alloc_way_i[w]) begin
        tag_q <= alloc_tag_i;
      end
    end

    // Grants, reads, fills and clears wait one cycle in the group registers before they reach
    // these flops, so the line state is returned with them laid over. A fill that meets an
    // allocation is of the previous line and is dropped.
    assign valid_o[w]    = (valid_q && !clear_i) || alloc_way_i[w];
    assign filled_o[w]   = ((filled_q && !clear_i) || fill_way_i[w]) && !alloc_way_i[w];
    assign unpinned_o[w] = (clear_i || (pins_q == PinW'(down))) && (up == '0);
    assign tags[w]       = tag_q;

`ifndef SYNTHESIS
    // pending reads release pins that the flops still hold
    property p_pins_cover_reads;
      @(posedge clk_i) disable iff (!rst_ni) pins_q >= PinW'(down);
    endproperty
    assert property (p_pins_cover_reads);
`endif
  end

  // recency, touched by at most one port per cycle
  always_comb begin
    touched = '0;
    for (int p = 0; p < NumPorts; p++) begin
      touched = touched | grant_way_i[p];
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
    assign look_tags_o[p] = look_sel_i[p] ? tags : '0;
    assign look_valid_o[p] = look_sel_i[p] ? valid_o : '0;
    assign look_unpinned_o[p] = look_sel_i[p] ? unpinned_o : '0;
    assign look_older_o[p] = look_sel_i[p] ? older_q : '0;
  end

`ifndef SYNTHESIS
  for (genvar p = 0; p < NumPorts; p++) begin : gen_port_checks
    for (genvar q = p + 1; q < NumPorts; q++) begin : gen_pair
      property p_one_touch_per_set;
        @(posedge clk_i) disable iff (!rst_ni) !((|grant_way_i[p]) && (|grant_way_i[q]));
      endproperty
      assert property (p_one_touch_per_set);
    end
  end
`endif

endmodule
