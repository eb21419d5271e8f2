module common_ram_check #(
    parameter int unsigned Width = 40,
    parameter int unsigned Depth = 24
) (
    input  logic clk_i,
    input  logic active_i,
    output int   errors_o,
    output int   reads_o
);

  localparam int unsigned AddrW = $clog2(Depth);

  logic             sp_req;
  logic             sp_we;
  logic [AddrW-1:0] sp_addr;
  logic [Width-1:0] sp_wdata;
  logic [Width-1:0] sp_rdata;

  logic             rf_we;
  logic [AddrW-1:0] rf_waddr;
  logic [Width-1:0] rf_wdata;
  logic             rf_re;
  logic [AddrW-1:0] rf_raddr;
  logic [Width-1:0] rf_rdata;

  logic [Width-1:0] sp_model        [Depth];
  logic             sp_known        [Depth];
  logic [Width-1:0] rf_model        [Depth];
  logic             rf_known        [Depth];

  logic             sp_expect_valid;
  logic [Width-1:0] sp_expect;
  logic             rf_expect_valid;
  logic [Width-1:0] rf_expect;

  irz_ram_sp #(
      .Width(Width),
      .Depth(Depth)
  ) u_sp (
      .clk_i  (clk_i),
      .req_i  (sp_req),
      .we_i   (sp_we),
      .addr_i (sp_addr),
      .wdata_i(sp_wdata),
      .rdata_o(sp_rdata)
  );

  irz_ram_1r1w #(
      .Width(Width),
      .Depth(Depth)
  ) u_rf (
      .clk_i  (clk_i),
      .we_i   (rf_we),
      .waddr_i(rf_waddr),
      .wdata_i(rf_wdata),
      .re_i   (rf_re),
      .raddr_i(rf_raddr),
      .rdata_o(rf_rdata)
  );

  function automatic logic [Width-1:0] random_word();
    logic [Width-1:0] word = '0;
    for (int i = 0; i < Width; i += 32) begin
      word = (word << 32) | Width'($urandom);
    end
    return word;
  endfunction

  initial begin
    errors_o = 0;
    reads_o = 0;
    sp_req = 1'b0;
    sp_we = 1'b0;
    sp_addr = '0;
    sp_wdata = '0;
    rf_we = 1'b0;
    rf_re = 1'b0;
    rf_waddr = '0;
    rf_raddr = '0;
    rf_wdata = '0;
    sp_expect_valid = 1'b0;
    rf_expect_valid = 1'b0;
    for (int i = 0; i < Depth; i++) begin
      sp_known[i] = 1'b0;
      rf_known[i] = 1'b0;
    end
  end

  always @(posedge clk_i) begin
    // compare reads issued last cycle
    if (sp_expect_valid) begin
      reads_o <= reads_o + 1;
      if (sp_rdata !== sp_expect) begin
        errors_o <= errors_o + 1;
        $display("%m: sp read %h, expected %h", sp_rdata, sp_expect);
      end
    end
    if (rf_expect_valid) begin
      reads_o <= reads_o + 1;
      if (rf_rdata !== rf_expect) begin
        errors_o <= errors_o + 1;
        $display("%m: 1r1w read %h, expected %h", rf_rdata, rf_expect);
      end
    end

    // model this cycle's accesses
    sp_expect_valid <= 1'b0;
    if (sp_req && sp_we) begin
      sp_model[sp_addr] = sp_wdata;
      sp_known[sp_addr] = 1'b1;
    end else if (sp_req && sp_known[sp_addr]) begin
      sp_expect_valid <= 1'b1;
      sp_expect <= sp_model[sp_addr];
    end

    // a read of the word written in the same cycle is not checked
    rf_expect_valid <= 1'b0;
    if (rf_re && rf_known[rf_raddr] && !(rf_we && rf_waddr == rf_raddr)) begin
      rf_expect_valid <= 1'b1;
      rf_expect <= rf_model[rf_raddr];
    end
    if (rf_we) begin
      rf_model[rf_waddr] = rf_wdata;
      rf_known[rf_waddr] = 1'b1;
    end

    // next accesses
    sp_req <= active_i && ($urandom_range(99) < 70);
    sp_we <= ($urandom_range(99) < 40);
    sp_addr <= AddrW'($urandom_range(Depth - 1));
    sp_wdata <= random_word();
    rf_we <= active_i && ($urandom_range(99) < 50);
    rf_waddr <= AddrW'($urandom_range(Depth - 1));
    rf_wdata <= random_word();
    rf_re <= active_i && ($urandom_range(99) < 60);
    rf_raddr <= AddrW'($urandom_range(Depth - 1));
  end

endmodule
