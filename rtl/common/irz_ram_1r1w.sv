module irz_ram_1r1w #(
    parameter  int unsigned Width = 64,
    parameter  int unsigned Depth = 64,
    localparam int unsigned AddrW = $clog2(Depth)
) (
    input  logic             clk_i,
    input  logic             we_i,
    input  logic [AddrW-1:0] waddr_i,
    input  logic [Width-1:0] wdata_i,
    input  logic             re_i,
    input  logic [AddrW-1:0] raddr_i,
    output logic [Width-1:0] rdata_o
);

  if (Depth < 2) begin : gen_depth_check
    $error("irz_ram_1r1w: Depth must be at least 2");
  end
  if (Width < 1) begin : gen_width_check
    $error("irz_ram_1r1w: Width must be at least 1");
  end

`ifdef IRZ_MACROS
  // fakeregfile tiles, deepest first
  localparam int unsigned MacroKind =
      ((Width % 64 == 0) && (Depth % 128 == 0)) ? 1 :
      ((Width % 64 == 0) && (Depth % 64 == 0)) ? 2 :
      ((Width % 46 == 0) && (Depth % 32 == 0)) ? 3 : 0;
  localparam int unsigned MacroWidth = (MacroKind == 3) ? 46 : 64;
  localparam int unsigned MacroDepth = (MacroKind == 1) ? 128 : (MacroKind == 2) ? 64 : 32;
  localparam int unsigned MacroAddrW = $clog2(MacroDepth);
  localparam int unsigned Banks = Depth / MacroDepth;
  localparam int unsigned Slices = Width / MacroWidth;
  localparam int unsigned BankW = (Banks > 1) ? $clog2(Banks) : 1;

  if (MacroKind == 0) begin : gen_flops
`ifndef SYNTHESIS
    // yosys-slang stops at elaboration tasks, so the note is only seen in simulation and lint
    $info(
        "irz_ram_1r1w: %0d x %0d bits has no fakeregfile tiling and is built from flops",
        Depth,
        Width
    );
`endif

    logic [Width-1:0] storage_q[Depth];

    always_ff @(posedge clk_i) begin
      if (we_i) begin
        storage_q[waddr_i] <= wdata_i;
      end
      if (re_i) begin
        rdata_o <= storage_q[raddr_i];
      end
    end
  end else begin : gen_macros
    logic [Banks-1:0][Width-1:0] bank_rdata;
    logic [BankW-1:0] write_bank;
    logic [BankW-1:0] read_bank;
    logic [BankW-1:0] read_bank_q;

    if (Banks > 1) begin : gen_bank_sel
      assign write_bank = waddr_i[AddrW-1:MacroAddrW];
      assign read_bank  = raddr_i[AddrW-1:MacroAddrW];
    end else begin : gen_one_bank
      assign write_bank = '0;
      assign read_bank  = '0;
    end

    for (genvar b = 0; b < Banks; b++) begin : gen_bank
      logic bank_we;
      logic bank_re;

      assign bank_we = we_i && (write_bank == BankW'(b));
      assign bank_re = re_i && (read_bank == BankW'(b));

      for (genvar s = 0; s < Slices; s++) begin : gen_slice
        if (MacroKind == 1) begin : gen_128x64
          fakeregfile_128x64 u_macro (
              .wclk     (clk_i),
              .wen_in   (bank_we),
              .waddr_in (waddr_i[MacroAddrW-1:0]),
              .wdata_in (wdata_i[s*MacroWidth+:MacroWidth]),
              .wmask_in ({MacroWidth{1'b1}}),
              .rclk     (clk_i),
              .ren_in   (bank_re),
              .raddr_in (raddr_i[MacroAddrW-1:0]),
              .rdata_out(bank_rdata[b][s*MacroWidth+:MacroWidth])
          );
        end else if (MacroKind == 2) begin : gen_64x64
          fakeregfile_64x64 u_macro (
              .wclk     (clk_i),
              .wen_in   (bank_we),
              .waddr_in (waddr_i[MacroAddrW-1:0]),
              .wdata_in (wdata_i[s*MacroWidth+:MacroWidth]),
              .wmask_in ({MacroWidth{1'b1}}),
              .rclk     (clk_i),
              .ren_in   (bank_re),
              .raddr_in (raddr_i[MacroAddrW-1:0]),
              .rdata_out(bank_rdata[b][s*MacroWidth+:MacroWidth])
          );
        end else begin : gen_32x46
          fakeregfile_32x46 u_macro (
              .wclk     (clk_i),
              .wen_in   (bank_we),
              .waddr_in (waddr_i[MacroAddrW-1:0]),
              .wdata_in (wdata_i[s*MacroWidth+:MacroWidth]),
              .wmask_in ({MacroWidth{1'b1}}),
              .rclk     (clk_i),
              .ren_in   (bank_re),
              .raddr_in (raddr_i[MacroAddrW-1:0]),
              .rdata_out(bank_rdata[b][s*MacroWidth+:MacroWidth])
          );
        end
      end
    end

    // read bank select
    always_ff @(posedge clk_i) begin
      if (re_i) begin
        read_bank_q <= read_bank;
      end
    end

    assign rdata_o = bank_rdata[read_bank_q];
  end
`else
  logic [Width-1:0] storage_q[Depth];

  always_ff @(posedge clk_i) begin
    if (we_i) begin
      storage_q[waddr_i] <= wdata_i;
    end
    if (re_i) begin
      rdata_o <= storage_q[raddr_i];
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
    property p_waddr_in_range;
      @(posedge clk_i) disable iff (!checks_armed) we_i |-> {1'b0, waddr_i} < (AddrW + 1)'(Depth);
    endproperty
    assert property (p_waddr_in_range);

    property p_raddr_in_range;
      @(posedge clk_i) disable iff (!checks_armed) re_i |-> {1'b0, raddr_i} < (AddrW + 1)'(Depth);
    endproperty
    assert property (p_raddr_in_range);
  end

  property p_known_request;
    @(posedge clk_i) disable iff (!checks_armed) !$isunknown(
        {we_i, re_i}
    );
  endproperty
  assert property (p_known_request);
`endif

endmodule
