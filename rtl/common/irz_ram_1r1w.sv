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
  // fakeregfile macros, area in um2
  typedef enum int unsigned {
    Macro128x64,
    Macro64x64,
    Macro32x46,
    NumMacros
  } macro_e;

  function automatic int unsigned macro_depth(macro_e macro);
    case (macro)
      Macro128x64: return 128;
      Macro64x64:  return 64;
      default:     return 32;
    endcase
  endfunction

  function automatic int unsigned macro_width(macro_e macro);
    case (macro)
      Macro128x64: return 64;
      Macro64x64:  return 64;
      default:     return 46;
    endcase
  endfunction

  function automatic int unsigned macro_area(macro_e macro);
    case (macro)
      Macro128x64: return 275;
      Macro64x64:  return 229;
      default:     return 82;
    endcase
  endfunction

  function automatic int unsigned tiling_area(macro_e macro);
    int unsigned slices;
    int unsigned banks;
    slices = (Width + macro_width(macro) - 1) / macro_width(macro);
    banks  = (Depth + macro_depth(macro) - 1) / macro_depth(macro);
    return slices * banks * macro_area(macro);
  endfunction

  // least area, the earlier macro on a tie
  function automatic macro_e cheapest_macro();
    macro_e best;
    best = Macro128x64;
    for (int unsigned m = 1; m < NumMacros; m++) begin
      if (tiling_area(macro_e'(m)) < tiling_area(best)) begin
        best = macro_e'(m);
      end
    end
    return best;
  endfunction

  localparam macro_e Macro = cheapest_macro();
  localparam int unsigned MacroDepth = macro_depth(Macro);
  localparam int unsigned MacroWidth = macro_width(Macro);
  localparam int unsigned MacroAddrW = $clog2(MacroDepth);
  localparam int unsigned Banks = (Depth + MacroDepth - 1) / MacroDepth;
  localparam int unsigned Slices = (Width + MacroWidth - 1) / MacroWidth;
  localparam int unsigned PadWidth = Slices * MacroWidth;
  localparam int unsigned BankW = (Banks > 1) ? $clog2(Banks) : 1;

  // arrays of up to FlopBits stay in flops, where a macro would be mostly empty
  localparam int unsigned FlopBits = 4096;
  localparam bit UseMacros = (Width * Depth > FlopBits);
`else
  localparam bit UseMacros = 1'b0;
`endif

  if (!UseMacros) begin : gen_flops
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
`ifdef IRZ_MACROS
    logic [PadWidth-1:0] wdata_padded;
    logic [MacroAddrW-1:0] macro_waddr;
    logic [MacroAddrW-1:0] macro_raddr;
    logic [BankW-1:0] write_bank;
    logic [BankW-1:0] read_bank;
    // verilator lint_off UNUSEDSIGNAL
    logic [2**BankW-1:0][PadWidth-1:0] bank_rdata;
    logic [PadWidth-1:0] read_word;
    // verilator lint_on UNUSEDSIGNAL

    // padding columns are written with zeros and never read
    assign wdata_padded = PadWidth'(wdata_i);

    if (Banks > 1) begin : gen_bank_sel
      assign write_bank  = waddr_i[AddrW-1:MacroAddrW];
      assign read_bank   = raddr_i[AddrW-1:MacroAddrW];
      assign macro_waddr = waddr_i[MacroAddrW-1:0];
      assign macro_raddr = raddr_i[MacroAddrW-1:0];
    end else begin : gen_one_bank
      assign write_bank  = '0;
      assign read_bank   = '0;
      assign macro_waddr = MacroAddrW'(waddr_i);
      assign macro_raddr = MacroAddrW'(raddr_i);
    end

    for (genvar b = 0; b < 2 ** BankW; b++) begin : gen_bank
      if (b < Banks) begin : gen_used
        logic bank_we;
        logic bank_re;

        assign bank_we = we_i && (write_bank == BankW'(b));
        assign bank_re = re_i && (read_bank == BankW'(b));

        for (genvar s = 0; s < Slices; s++) begin : gen_slice
          if (Macro == Macro128x64) begin : gen_128x64
            fakeregfile_128x64 u_macro (
                .wclk     (clk_i),
                .wen_in   (bank_we),
                .waddr_in (macro_waddr),
                .wdata_in (wdata_padded[s*MacroWidth+:MacroWidth]),
                .wmask_in ({MacroWidth{1'b1}}),
                .rclk     (clk_i),
                .ren_in   (bank_re),
                .raddr_in (macro_raddr),
                .rdata_out(bank_rdata[b][s*MacroWidth+:MacroWidth])
            );
          end else if (Macro == Macro64x64) begin : gen_64x64
            fakeregfile_64x64 u_macro (
                .wclk     (clk_i),
                .wen_in   (bank_we),
                .waddr_in (macro_waddr),
                .wdata_in (wdata_padded[s*MacroWidth+:MacroWidth]),
                .wmask_in ({MacroWidth{1'b1}}),
                .rclk     (clk_i),
                .ren_in   (bank_re),
                .raddr_in (macro_raddr),
                .rdata_out(bank_rdata[b][s*MacroWidth+:MacroWidth])
            );
          end else begin : gen_32x46
            fakeregfile_32x46 u_macro (
                .wclk     (clk_i),
                .wen_in   (bank_we),
                .waddr_in (macro_waddr),
                .wdata_in (wdata_padded[s*MacroWidth+:MacroWidth]),
                .wmask_in ({MacroWidth{1'b1}}),
                .rclk     (clk_i),
                .ren_in   (bank_re),
                .raddr_in (macro_raddr),
                .rdata_out(bank_rdata[b][s*MacroWidth+:MacroWidth])
            );
          end
        end
      end else begin : gen_unused
        assign bank_rdata[b] = '0;
      end
    end

    // depth tiles muxed by the registered bank
    if (Banks > 1) begin : gen_read_mux
      logic [BankW-1:0] read_bank_q;

      always_ff @(posedge clk_i) begin
        if (re_i) begin
          read_bank_q <= read_bank;
        end
      end

      assign read_word = bank_rdata[read_bank_q];
    end else begin : gen_read_direct
      assign read_word = bank_rdata[0];
    end

    assign rdata_o = read_word[Width-1:0];
`endif
  end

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
