module irz_gemm_feed_abuf #(
    parameter irz_pkg::irz_cfg_t Cfg = irz_pkg::IrzDefaultCfg,
    localparam int unsigned HalfBeats = Cfg.AwinBytes / 2 / irz_pkg::BeatBytes,
    localparam int unsigned SlotW = $clog2(HalfBeats),
    localparam int unsigned RowW = SlotW - 1
) (
    input  logic                                                clk_i,
    input  logic                                                rst_ni,
    input  logic                                                rd_valid_i,
    input  logic                                                rd_half_i,
    input  logic [             RowW-1:0]                        rd_row_i,
    input  logic [                  1:0]                        rd_banks_i,
    output logic [                  1:0][irz_pkg::AxiDataW-1:0] rd_data_o,
    input  logic                                                wr_valid_i,
    output logic                                                wr_ready_o,
    input  logic                                                wr_half_i,
    input  logic [            SlotW-1:0]                        wr_slot_i,
    input  logic [irz_pkg::AxiDataW-1:0]                        wr_data_i
);

  import irz_pkg::*;

  localparam int unsigned NumHalves = 2;
  localparam int unsigned NumBanks = 2;
  localparam int unsigned BankRows = HalfBeats / NumBanks;

  logic [NumHalves-1:0][NumBanks-1:0][AxiDataW-1:0] bank_rdata;
  logic read_half_q;
  logic wr_bank;
  logic conflict;

  // reads win, the loader holds its beat for a cycle
  assign wr_bank = wr_slot_i[0];
  assign conflict = rd_valid_i && (rd_half_i == wr_half_i) && rd_banks_i[wr_bank];
  assign wr_ready_o = !conflict;

  for (genvar h = 0; h < NumHalves; h++) begin : g_half
    for (genvar b = 0; b < NumBanks; b++) begin : g_bank
      logic read_sel;
      logic write_sel;
      logic [RowW-1:0] addr;

      assign read_sel = rd_valid_i && (rd_half_i == 1'(h)) && rd_banks_i[b];
      assign write_sel = wr_valid_i && !conflict && (wr_half_i == 1'(h)) && (wr_bank == 1'(b));
      assign addr = read_sel ? rd_row_i : wr_slot_i[SlotW-1:1];

      irz_ram_sp #(
          .Width(AxiDataW),
          .Depth(BankRows)
      ) u_ram (
          .clk_i  (clk_i),
          .req_i  (read_sel || write_sel),
          .we_i   (!read_sel),
          .addr_i (addr),
          .wdata_i(wr_data_i),
          .rdata_o(bank_rdata[h][b])
      );
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      read_half_q <= 1'b0;
    end else if (rd_valid_i) begin
      read_half_q <= rd_half_i;
    end
  end

  assign rd_data_o = bank_rdata[read_half_q];

`ifndef SYNTHESIS
  write_slot_bank_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      wr_valid_i && !wr_ready_o |-> rd_valid_i && rd_half_i == wr_half_i);
  read_some_bank_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) rd_valid_i |-> rd_banks_i != '0);
`endif

endmodule
