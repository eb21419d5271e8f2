module irz_pnr_bcache_tags #(
    localparam irz_pkg::irz_cfg_t Cfg = irz_pkg::IrzTestCfg,
    localparam int unsigned SlotW = $clog2(Cfg.BcacheLines),
    localparam int unsigned AheadW = $clog2(Cfg.Lookahead)
) (
    input logic clk_i,
    input logic rst_ni,
    input logic clear_i,
    input logic look_valid_i,
    output logic look_ready_o,
    input irz_bcache_pkg::irz_bcache_look_t look_i,
    input logic [Cfg.Lookahead-1:0] key_valid_i,
    input logic [irz_bcache_pkg::KeyW-1:0] keys_i[Cfg.Lookahead],
    input logic [AheadW-1:0] key_head_i,
    output logic pin_valid_o,
    input logic pin_ready_i,
    output logic [SlotW-1:0] pin_slot_o,
    output logic [3:0] fill_valid_o,
    input logic [3:0] fill_ready_i,
    output logic [SlotW-1:0] fill_slot_o,
    output logic [irz_bcache_pkg::LineAddrW-1:0] fill_line_o,
    output logic [1:0] fill_first_beat_o,
    output logic [1:0] fill_last_beat_o,
    input logic unpin_valid_i,
    input logic [SlotW-1:0] unpin_slot_i,
    input logic [3:0] done_valid_i,
    input logic [SlotW-1:0] done_slot_i[4],
    output logic [Cfg.BcacheLines-1:0] filled_o,
    output logic busy_o
);

  irz_bcache_tags #(
      .Cfg(Cfg)
  ) u_bcache_tags (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .clear_i          (clear_i),
      .look_valid_i     (look_valid_i),
      .look_ready_o     (look_ready_o),
      .look_i           (look_i),
      .key_valid_i      (key_valid_i),
      .keys_i           (keys_i),
      .key_head_i       (key_head_i),
      .pin_valid_o      (pin_valid_o),
      .pin_ready_i      (pin_ready_i),
      .pin_slot_o       (pin_slot_o),
      .fill_valid_o     (fill_valid_o),
      .fill_ready_i     (fill_ready_i),
      .fill_slot_o      (fill_slot_o),
      .fill_line_o      (fill_line_o),
      .fill_first_beat_o(fill_first_beat_o),
      .fill_last_beat_o (fill_last_beat_o),
      .unpin_valid_i    (unpin_valid_i),
      .unpin_slot_i     (unpin_slot_i),
      .done_valid_i     (done_valid_i),
      .done_slot_i      (done_slot_i),
      .filled_o         (filled_o),
      .busy_o           (busy_o)
  );

endmodule
