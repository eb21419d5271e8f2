module irz_ram_sp #(
    parameter  int unsigned Width = 64,
    parameter  int unsigned Depth = 256,
    localparam int unsigned AddrW = $clog2(Depth)
) (
    input  logic             clk_i,
    input  logic             req_i,
    input  logic             we_i,
    input  logic [AddrW-1:0] addr_i,
    input  logic [Width-1:0] wdata_i,
    output logic [Width-1:0] rdata_o
);

  if (Depth < 2) begin : gen_depth_check
    $error("irz_ram_sp: Depth must be at least 2");
  end
  if (Width < 1) begin : gen_width_check
    $error("irz_ram_sp: Width must be at least 1");
  end

`ifdef IRZ_MACROS
  // fakeram7 tiles, widest and deepest first
  localparam int unsigned MacroKind =
      ((Width % 256 == 0) && (Depth % 256 == 0)) ? 1 :
      ((Width % 256 == 0) && (Depth % 64 == 0)) ? 2 :
      ((Width % 64 == 0) && (Depth % 128 == 0)) ? 3 :
      ((Width % 32 == 0) && (Depth % 256 == 0)) ? 4 : 0;
  localparam int unsigned MacroWidth =
      (MacroKind == 1 || MacroKind == 2) ? 256 : (MacroKind == 3) ? 64 : 32;
  localparam int unsigned MacroDepth =
      (MacroKind == 1 || MacroKind == 4) ? 256 : (MacroKind == 2) ? 64 : 128;
  localparam int unsigned MacroAddrW = $clog2(MacroDepth);
  localparam int unsigned Banks = Depth / MacroDepth;
  localparam int unsigned Slices = Width / MacroWidth;
  localparam int unsigned BankW = (Banks > 1) ? $clog2(Banks) : 1;

  if (MacroKind == 0) begin : gen_flops
`ifndef SYNTHESIS
    // yosys-slang stops at elaboration tasks, so the note is only seen in simulation and lint
    $info(
        "irz_ram_sp: %0d x %0d bits has no fakeram7 tiling and is built from flops", Depth, Width
    );
`endif

    logic [Width-1:0] storage_q[Depth];

    always_ff @(posedge clk_i) begin
      if (req_i) begin
        if (we_i) begin
          storage_q[addr_i] <= wdata_i;
        end else begin
          rdata_o <= storage_q[addr_i];
        end
      end
    end
  end else begin : gen_macros
    logic [Banks-1:0][Width-1:0] bank_rdata;
    logic [BankW-1:0] bank_sel;
    logic [BankW-1:0] read_bank_q;

    if (Banks > 1) begin : gen_bank_sel
      assign bank_sel = addr_i[AddrW-1:MacroAddrW];
    end else begin : gen_one_bank
      assign bank_sel = '0;
    end

    for (genvar b = 0; b < Banks; b++) begin : gen_bank
      logic bank_ce;

      assign bank_ce = req_i && (bank_sel == BankW'(b));

      for (genvar s = 0; s < Slices; s++) begin : gen_slice
        if (MacroKind == 1) begin : gen_256x256
          fakeram7_256x256 u_macro (
              .clk    (clk_i),
              .ce_in  (bank_ce),
              .we_in  (we_i),
              .addr_in(addr_i[MacroAddrW-1:0]),
              .wd_in  (wdata_i[s*MacroWidth+:MacroWidth]),
              .rd_out (bank_rdata[b][s*MacroWidth+:MacroWidth])
          );
        end else if (MacroKind == 2) begin : gen_64x256
          fakeram7_64x256 u_macro (
              .clk    (clk_i),
              .ce_in  (bank_ce),
              .we_in  (we_i),
              .addr_in(addr_i[MacroAddrW-1:0]),
              .wd_in  (wdata_i[s*MacroWidth+:MacroWidth]),
              .rd_out (bank_rdata[b][s*MacroWidth+:MacroWidth])
          );
        end else if (MacroKind == 3) begin : gen_128x64
          fakeram7_128x64 u_macro (
              .clk    (clk_i),
              .ce_in  (bank_ce),
              .we_in  (we_i),
              .addr_in(addr_i[MacroAddrW-1:0]),
              .wd_in  (wdata_i[s*MacroWidth+:MacroWidth]),
              .rd_out (bank_rdata[b][s*MacroWidth+:MacroWidth])
          );
        end else begin : gen_256x32
          fakeram7_256x32 u_macro (
              .clk    (clk_i),
              .ce_in  (bank_ce),
              .we_in  (we_i),
              .addr_in(addr_i[MacroAddrW-1:0]),
              .wd_in  (wdata_i[s*MacroWidth+:MacroWidth]),
              .rd_out (bank_rdata[b][s*MacroWidth+:MacroWidth])
          );
        end
      end
    end

    // read bank select
    always_ff @(posedge clk_i) begin
      if (req_i && !we_i) begin
        read_bank_q <= bank_sel;
      end
    end

    assign rdata_o = bank_rdata[read_bank_q];
  end
`else
  logic [Width-1:0] storage_q[Depth];

  always_ff @(posedge clk_i) begin
    if (req_i) begin
      if (we_i) begin
        storage_q[addr_i] <= wdata_i;
      end else begin
        rdata_o <= storage_q[addr_i];
      end
    end
  end
`endif

`ifndef SYNTHESIS
  // skip the first edge, because enables can still come from flops that only reset on that edge
  // when the reset was low from time zero
  logic checks_armed;

  initial begin
    checks_armed = 1'b0;
  end

  always @(posedge clk_i) begin
    checks_armed <= 1'b1;
  end

  if (2 ** AddrW != Depth) begin : gen_range_check
    property p_addr_in_range;
      @(posedge clk_i) disable iff (!checks_armed) req_i |-> {1'b0, addr_i} < (AddrW + 1)'(Depth);
    endproperty
    assert property (p_addr_in_range);
  end

  property p_known_request;
    @(posedge clk_i) disable iff (!checks_armed) req_i |-> !$isunknown(
        {we_i, addr_i}
    );
  endproperty
  assert property (p_known_request);
`endif

endmodule
