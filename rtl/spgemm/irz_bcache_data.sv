module irz_bcache_data #(
    parameter  irz_pkg::irz_cfg_t Cfg   = irz_pkg::IrzDefaultCfg,
    localparam int unsigned       SlotW = $clog2(Cfg.BcacheLines)
) (
    input  logic                         clk_i,
    input  logic                         rst_ni,
    // delivery read, data one cycle later
    input  logic                         rd_valid_i,
    input  logic [            SlotW-1:0] rd_slot_i,
    input  logic [                  1:0] rd_beat_i,
    output logic [irz_pkg::AxiDataW-1:0] rd_data_o,
    // fill writes, one per channel
    input  logic [                  3:0] wr_valid_i,
    output logic [                  3:0] wr_grant_o,
    input  logic [            SlotW-1:0] wr_slot_i [4],
    input  logic [                  1:0] wr_beat_i [4],
    input  logic [irz_pkg::AxiDataW-1:0] wr_data_i [4]
);

  import irz_pkg::*;

  localparam int unsigned NumBanks = 8;
  localparam int unsigned BankSelW = 3;
  localparam int unsigned RowW = SlotW - 1;
  localparam int unsigned NumSlices = 2;
  localparam int unsigned SliceW = AxiDataW / NumSlices;

  if (SlotW < 3) begin : gen_size_check
    $error("irz_bcache_data: BcacheLines must be at least 8");
  end

  // the four beats of a line sit in four banks, rotated by slot so that fills on several
  // channels fall apart after one collision
  function automatic logic [BankSelW-1:0] bank_of(logic [2:0] slot_low, logic [1:0] beat);
    return {slot_low[0], beat + slot_low[2:1]};
  endfunction

  logic [BankSelW-1:0] rd_bank;
  logic [BankSelW-1:0] rd_bank_q;
  logic [         1:0] prio_q;
  logic [NumBanks-1:0] bank_req;
  logic [NumBanks-1:0] bank_we;
  logic [    RowW-1:0] bank_row   [NumBanks];
  logic [         1:0] bank_source[NumBanks];

  assign rd_bank = bank_of(rd_slot_i[2:0], rd_beat_i);

  // reads first, then writes in rotating order
  always_comb begin
    logic [NumBanks-1:0] taken;
    bank_req = '0;
    bank_we = '0;
    wr_grant_o = '0;
    for (int b = 0; b < NumBanks; b++) begin
      bank_row[b]    = '0;
      bank_source[b] = '0;
    end
    taken = '0;
    if (rd_valid_i) begin
      taken[rd_bank] = 1'b1;
      bank_req[rd_bank] = 1'b1;
      bank_row[rd_bank] = rd_slot_i[SlotW-1:1];
    end
    for (int i = 0; i < 4; i++) begin
      logic [1:0] c;
      logic [BankSelW-1:0] b;
      c = prio_q + 2'(i);
      b = bank_of(wr_slot_i[c][2:0], wr_beat_i[c]);
      if (wr_valid_i[c] && !taken[b]) begin
        taken[b] = 1'b1;
        wr_grant_o[c] = 1'b1;
        bank_req[b] = 1'b1;
        bank_we[b] = 1'b1;
        bank_row[b] = wr_slot_i[c][SlotW-1:1];
        bank_source[b] = c;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      prio_q <= '0;
    end else begin
      prio_q <= prio_q + 2'd1;
    end
  end

  always_ff @(posedge clk_i) begin
    if (rd_valid_i) begin
      rd_bank_q <= rd_bank;
    end
  end

  // two bit slices of every bank, because the data multiplexers map to about 9,000 more cells
  // unsliced. A narrower slice would leave the banks of the layout configuration at 4,096 bits,
  // which the RAM wrapper builds from flops.
  for (genvar s = 0; s < NumSlices; s++) begin : gen_slice
    logic [SliceW-1:0] slice_wdata[4];

    for (genvar c = 0; c < 4; c++) begin : gen_channel
      assign slice_wdata[c] = wr_data_i[c][s*SliceW+:SliceW];
    end

    irz_bcache_data_slice #(
        .Cfg  (Cfg),
        .Width(SliceW)
    ) u_slice (
        .clk_i        (clk_i),
        .rst_ni       (rst_ni),
        .bank_req_i   (bank_req),
        .bank_we_i    (bank_we),
        .bank_row_i   (bank_row),
        .bank_source_i(bank_source),
        .wr_data_i    (slice_wdata),
        .rd_bank_i    (rd_bank_q),
        .rd_data_o    (rd_data_o[s*SliceW+:SliceW])
    );
  end

`ifndef SYNTHESIS
  logic bank_conflict;

  always_comb begin
    bank_conflict = 1'b0;
    for (int c = 0; c < 4; c++) begin
      if (wr_grant_o[c] && rd_valid_i && (bank_of(
              wr_slot_i[c][2:0], wr_beat_i[c]
          ) == rd_bank)) begin
        bank_conflict = 1'b1;
      end
      for (int d = c + 1; d < 4; d++) begin
        if (wr_grant_o[c] && wr_grant_o[d] && (bank_of(
                wr_slot_i[c][2:0], wr_beat_i[c]
            ) == bank_of(
                wr_slot_i[d][2:0], wr_beat_i[d]
            ))) begin
          bank_conflict = 1'b1;
        end
      end
    end
  end

  property p_one_access_per_bank;
    @(posedge clk_i) disable iff (!rst_ni) !bank_conflict;
  endproperty
  assert property (p_one_access_per_bank);

  property p_grant_valid;
    @(posedge clk_i) disable iff (!rst_ni) (wr_grant_o & ~wr_valid_i) == '0;
  endproperty
  assert property (p_grant_valid);
`endif

endmodule
