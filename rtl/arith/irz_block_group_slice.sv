module irz_block_group_slice #(
    parameter irz_pkg::irz_cfg_t Cfg = irz_pkg::IrzDefaultCfg
) (
    input  logic                                                    clk_i,
    input  logic                                                    write_i,
    input  logic                                                    write_buf_i,
    input  logic [irz_pkg::GroupSlotW-1:0]                          write_slot_i,
    input  logic [                   63:0]                          write_data_i,
    input  logic [       Cfg.NumUnits-1:0]                          read_buf_i,
    input  logic [       Cfg.NumUnits-1:0][irz_pkg::GroupSlotW-1:0] read_slot_i,
    output logic [       Cfg.NumUnits-1:0][                   63:0] read_data_o
);

  import irz_pkg::*;

  localparam int unsigned NumBufs = 2;
  localparam int unsigned SliceW = 64;

  // 64 bits of every slot of both group buffers
  logic [NumBufs-1:0][GroupSlots-1:0][SliceW-1:0] data_q;

  always_ff @(posedge clk_i) begin
    if (write_i) begin
      data_q[write_buf_i][write_slot_i] <= write_data_i;
    end
  end

  // one read per unit, in the cycle its issue stage names the slot
  for (genvar u = 0; u < Cfg.NumUnits; u++) begin : g_read
    assign read_data_o[u] = data_q[read_buf_i[u]][read_slot_i[u]];
  end

endmodule
