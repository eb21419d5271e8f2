module irz_bcache_data_slice #(
    parameter  irz_pkg::irz_cfg_t Cfg      = irz_pkg::IrzDefaultCfg,
    parameter  int unsigned       Width    = 256,
    localparam int unsigned       NumBanks = 8,
    localparam int unsigned       BankSelW = $clog2(NumBanks),
    localparam int unsigned       RowW     = $clog2(Cfg.BcacheLines) - 1
) (
    input  logic                clk_i,
    input  logic                rst_ni,
    input  logic [NumBanks-1:0] bank_req_i,
    input  logic [NumBanks-1:0] bank_we_i,
    input  logic [    RowW-1:0] bank_row_i   [NumBanks],
    input  logic [         1:0] bank_source_i[NumBanks],
    input  logic [   Width-1:0] wr_data_i    [       4],
    input  logic [BankSelW-1:0] rd_bank_i,
    output logic [   Width-1:0] rd_data_o
);

  logic [Width-1:0] bank_wdata[NumBanks];
  logic [Width-1:0] bank_rdata[NumBanks];

  for (genvar b = 0; b < NumBanks; b++) begin : gen_bank
    assign bank_wdata[b] = wr_data_i[bank_source_i[b]];

    irz_ram_sp #(
        .Width(Width),
        .Depth(Cfg.BcacheLines / 2)
    ) u_ram (
        .clk_i  (clk_i),
        .req_i  (bank_req_i[b]),
        .we_i   (bank_we_i[b]),
        .addr_i (bank_row_i[b]),
        .wdata_i(bank_wdata[b]),
        .rdata_o(bank_rdata[b])
    );
  end

  assign rd_data_o = bank_rdata[rd_bank_i];

`ifndef SYNTHESIS
  property p_write_needs_request;
    @(posedge clk_i) disable iff (!rst_ni) (bank_we_i & ~bank_req_i) == '0;
  endproperty
  assert property (p_write_needs_request);
`endif

endmodule
