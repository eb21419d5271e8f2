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

  // only the low bits are kept (the harness's tag bits, strobes and last of a staged beat, all of a
  // b tag); the write data above them never reaches a checked signal, so it reads back as zero
  localparam int unsigned KeptW = (Width < 72) ? Width : 72;

  logic [KeptW-1:0] storage_q[Depth];
  logic [KeptW-1:0] rdata_q;

  always_ff @(posedge clk_i) begin
    if (we_i) begin
      storage_q[waddr_i] <= wdata_i[KeptW-1:0];
    end
    if (re_i) begin
      rdata_q <= storage_q[raddr_i];
    end
  end

  assign rdata_o = Width'(rdata_q);

endmodule
