module irz_spmv_stage #(
    parameter irz_pkg::irz_cfg_t Cfg = irz_pkg::IrzDefaultCfg,
    localparam int unsigned NumCtx = Cfg.SpmvCtxPerUnit,
    localparam int unsigned CtxW = $clog2(NumCtx),
    localparam int unsigned StageW = $clog2(Cfg.StageBlocksPerCtx),
    localparam int unsigned RelBeatW = 34
) (
    input  logic                                   clk_i,
    input  logic                                   rst_ni,
    input  logic                                   clear_i,
    output logic                                   busy_o,
    // new row of a context
    input  logic                                   open_valid_i,
    input  logic                 [       CtxW-1:0] open_ctx_i,
    input  irz_pkg::axi_addr_t                     open_addr_i,
    input  logic                 [   RelBeatW-1:0] open_beats_i,
    input  logic                 [     NumCtx-1:0] active_i,
    // beats arrived and freed, relative to the row's first beat
    output logic                 [   RelBeatW-1:0] arrived_o     [NumCtx],
    input  logic                                   free_valid_i,
    input  logic                 [       CtxW-1:0] free_ctx_i,
    input  logic                 [   RelBeatW-1:0] free_to_i,
    // staging read
    input  logic                                   read_i,
    input  logic                 [CtxW+StageW-1:0] read_addr_i,
    output irz_pkg::axi_data_t                     read_data_o,
    // read client
    output logic                                   rd_req_valid_o,
    input  logic                                   rd_req_ready_i,
    output irz_pkg::irz_rd_req_t                   rd_req_o,
    input  logic                                   rd_rsp_valid_i,
    output logic                                   rd_rsp_ready_o,
    /* verilator lint_off UNUSEDSIGNAL */
    input  irz_pkg::irz_rd_rsp_t                   rd_rsp_i
    /* verilator lint_on UNUSEDSIGNAL */
);

  import irz_pkg::*;

  localparam int unsigned StageWords = Cfg.StageBlocksPerCtx;
  localparam int unsigned TagDepth = NumCtx * StageWords;
  localparam int unsigned HeldW = StageW + 1;
  localparam int unsigned AddrW = CtxW + StageW;
  localparam int unsigned BankDepth = (TagDepth > 128) ? 128 : TagDepth;
  localparam int unsigned NumBanks = TagDepth / BankDepth;
  localparam int unsigned BankAddrW = $clog2(BankDepth);
  localparam int unsigned BankSelW = (NumBanks > 1) ? $clog2(NumBanks) : 1;

  axi_addr_t                            addr_q       [  NumCtx];
  logic        [          RelBeatW-1:0] left_q       [  NumCtx];
  logic        [          RelBeatW-1:0] fetched_q    [  NumCtx];
  logic        [          RelBeatW-1:0] arrived_q    [  NumCtx];
  logic        [          RelBeatW-1:0] freed_q      [  NumCtx];

  logic        [            NumCtx-1:0] want;
  logic        [            NumCtx-1:0] urgent;
  logic        [            NumCtx-1:0] arb_req;
  logic        [                   2:0] burst        [  NumCtx];
  axi_addr_t                            next_addr;
  logic        [          RelBeatW-1:0] next_left;
  logic        [          RelBeatW-1:0] next_fetched;
  logic        [            NumCtx-1:0] grant;
  logic        [              CtxW-1:0] grant_ctx;
  logic                                 req_valid_q;
  irz_rd_req_t                          req_q;
  logic        [              CtxW-1:0] req_ctx_q;
  logic                                 pick;
  logic                                 tag_in_ready;
  logic                                 tag_valid;
  logic        [              CtxW-1:0] tag_ctx;
  /* verilator lint_off UNUSEDSIGNAL */
  logic        [$clog2(TagDepth+1)-1:0] tag_count;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                                 rsp_fire;
  logic        [             AddrW-1:0] waddr;
  logic        [          BankSelW-1:0] write_bank;
  logic        [          BankSelW-1:0] read_bank;
  axi_data_t                            bank_rdata   [NumBanks];

  // A context asks for the rest of its granule once the staging words are free. The words held
  // never exceed StageWords, so they are counted in the low bits of the beat counts only.
  always_comb begin
    for (int c = 0; c < NumCtx; c++) begin
      logic [2:0] to_granule;
      logic [HeldW-1:0] held;
      logic short_row;
      to_granule = 3'd4 - {1'b0, addr_q[c][7:6]};
      short_row = (left_q[c][RelBeatW-1:3] == '0) && (left_q[c][2:0] < to_granule);
      burst[c] = short_row ? left_q[c][2:0] : to_granule;
      held = fetched_q[c][HeldW-1:0] - freed_q[c][HeldW-1:0];
      want[c] = active_i[c] && (left_q[c] != '0) &&
          ((HeldW + 1)'(held) + (HeldW + 1)'(burst[c]) <= (HeldW + 1)'(StageWords));
      urgent[c] = want[c] && (held < HeldW'(StageWords / 2));
    end
  end

  // a context with less than half its staging in use, as at a row start, goes first
  assign arb_req = (|urgent) ? urgent : want;

  irz_rr_arb #(
      .N(NumCtx)
  ) u_arb (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .req_i      (arb_req),
      .grant_o    (grant),
      .grant_idx_o(grant_ctx),
      .advance_i  (pick)
  );

  assign pick = (|want) && (!req_valid_q || rd_req_ready_i) && !clear_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      req_valid_q <= 1'b0;
      req_q <= '0;
      req_ctx_q <= '0;
    end else if (clear_i) begin
      req_valid_q <= 1'b0;
    end else if (pick) begin
      req_valid_q <= 1'b1;
      req_q <= '{addr: addr_q[grant_ctx], len: 2'(burst[grant_ctx] - 3'd1)};
      req_ctx_q <= grant_ctx;
    end else if (rd_req_ready_i) begin
      req_valid_q <= 1'b0;
    end
  end

  // counts of the picked context, computed once and loaded into it
  assign next_addr = addr_q[grant_ctx] + {55'd0, burst[grant_ctx], 6'd0};
  assign next_left = left_q[grant_ctx] - RelBeatW'(burst[grant_ctx]);
  assign next_fetched = fetched_q[grant_ctx] + RelBeatW'(burst[grant_ctx]);

  assign rd_req_valid_o = req_valid_q;
  assign rd_req_o = req_q;

  // response order
  irz_fifo_ram #(
      .T    (logic [CtxW-1:0]),
      .Depth(TagDepth)
  ) u_tags (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (clear_i),
      .in_valid_i (req_valid_q && rd_req_ready_i),
      .in_ready_o (tag_in_ready),
      .in_data_i  (req_ctx_q),
      .out_valid_o(tag_valid),
      .out_ready_i(rsp_fire && rd_rsp_i.last),
      .out_data_o (tag_ctx),
      .count_o    (tag_count)
  );

  // data of a failed burst is stored as it comes, the command is killed anyway
  assign rd_rsp_ready_o = 1'b1;
  assign rsp_fire = rd_rsp_valid_i && !clear_i;

  // Staging RAM in banks of 128 words, each with its own instance. The address of each bank is
  // gated with that bank's enable, so no net drives the address pins of every macro of the unit,
  // because such a net is not buffered before placement.
  assign waddr = {tag_ctx, StageW'(arrived_q[tag_ctx])};

  if (NumBanks > 1) begin : gen_bank_sel
    logic [BankSelW-1:0] read_bank_q;

    assign write_bank = waddr[AddrW-1:BankAddrW];
    assign read_bank  = read_addr_i[AddrW-1:BankAddrW];

    always_ff @(posedge clk_i) begin
      if (read_i) begin
        read_bank_q <= read_bank;
      end
    end

    assign read_data_o = bank_rdata[read_bank_q];
  end else begin : gen_one_bank
    assign write_bank  = '0;
    assign read_bank   = '0;
    assign read_data_o = bank_rdata[0];
  end

  for (genvar b = 0; b < NumBanks; b++) begin : gen_bank
    logic                 bank_we;
    logic                 bank_re;
    logic [BankAddrW-1:0] bank_waddr;
    logic [BankAddrW-1:0] bank_raddr;

    assign bank_we = rsp_fire && (write_bank == BankSelW'(b));
    assign bank_re = read_i && (read_bank == BankSelW'(b));
    assign bank_waddr = waddr[BankAddrW-1:0] & {BankAddrW{bank_we}};
    assign bank_raddr = read_addr_i[BankAddrW-1:0] & {BankAddrW{bank_re}};

    irz_ram_1r1w #(
        .Width(AxiDataW),
        .Depth(BankDepth)
    ) u_ram (
        .clk_i  (clk_i),
        .we_i   (bank_we),
        .waddr_i(bank_waddr),
        .wdata_i(rd_rsp_i.data),
        .re_i   (bank_re),
        .raddr_i(bank_raddr),
        .rdata_o(bank_rdata[b])
    );
  end

  // per-context counters
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int c = 0; c < NumCtx; c++) begin
        addr_q[c] <= '0;
        left_q[c] <= '0;
        fetched_q[c] <= '0;
        arrived_q[c] <= '0;
        freed_q[c] <= '0;
      end
    end else if (clear_i) begin
      for (int c = 0; c < NumCtx; c++) begin
        left_q[c]    <= '0;
        fetched_q[c] <= '0;
        arrived_q[c] <= '0;
        freed_q[c]   <= '0;
      end
    end else begin
      for (int c = 0; c < NumCtx; c++) begin
        if (open_valid_i && (open_ctx_i == CtxW'(c))) begin
          addr_q[c] <= open_addr_i;
          left_q[c] <= open_beats_i;
          fetched_q[c] <= '0;
          arrived_q[c] <= '0;
          freed_q[c] <= '0;
        end else begin
          if (pick && grant[c]) begin
            addr_q[c] <= next_addr;
            left_q[c] <= next_left;
            fetched_q[c] <= next_fetched;
          end
          if (rsp_fire && (tag_ctx == CtxW'(c))) begin
            arrived_q[c] <= arrived_q[c] + 1'b1;
          end
          if (free_valid_i && (free_ctx_i == CtxW'(c))) begin
            freed_q[c] <= free_to_i;
          end
        end
      end
    end
  end

  assign arrived_o = arrived_q;
  assign busy_o = req_valid_q || tag_valid;

`ifndef SYNTHESIS
  property p_req_hold;
    @(posedge clk_i) disable iff (!rst_ni || clear_i)
    rd_req_valid_o && !rd_req_ready_i |=> rd_req_valid_o && $stable(
        rd_req_o
    );
  endproperty
  assert property (p_req_hold);

  property p_rsp_expected;
    @(posedge clk_i) disable iff (!rst_ni || clear_i) rd_rsp_valid_i |-> tag_valid;
  endproperty
  assert property (p_rsp_expected);

  property p_tag_room;
    @(posedge clk_i) disable iff (!rst_ni || clear_i) rd_req_valid_o |-> tag_in_ready;
  endproperty
  assert property (p_tag_room);

  property p_burst_in_granule;
    @(posedge clk_i) disable iff (!rst_ni)
    rd_req_valid_o |-> (32'(rd_req_o.addr[7:6]) + 32'(rd_req_o.len)) < 32'd4;
  endproperty
  assert property (p_burst_in_granule);

  for (genvar c = 0; c < NumCtx; c++) begin : gen_ctx_checks
    property p_reserved_words;
      @(posedge clk_i) disable iff (!rst_ni) (fetched_q[c] - freed_q[c]) <= RelBeatW'(StageWords);
    endproperty
    assert property (p_reserved_words);

    property p_arrived_within_fetched;
      @(posedge clk_i) disable iff (!rst_ni) arrived_q[c] <= fetched_q[c];
    endproperty
    assert property (p_arrived_within_fetched);
  end
`endif

endmodule
