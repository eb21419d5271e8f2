module irz_bcache_deliver #(
    parameter  irz_pkg::irz_cfg_t Cfg   = irz_pkg::IrzDefaultCfg,
    localparam int unsigned       SlotW = $clog2(Cfg.BcacheLines)
) (
    input  logic                                                     clk_i,
    input  logic                                                     rst_ni,
    input  logic                                                     clear_i,
    input  logic                                                     symbolic_i,
    input  logic                                                     fp64_i,
    // unit of 16 << unit_shift_i bytes (INT8 0, BF16 1, FP32 and FP64 2)
    input  logic                             [                  1:0] unit_shift_i,
    // k-groups in check order
    input  logic                                                     dgrp_valid_i,
    output logic                                                     dgrp_ready_o,
    input  irz_bcache_pkg::irz_bcache_dgrp_t                         dgrp_i,
    // pinned lines in check order
    input  logic                                                     pin_valid_i,
    output logic                                                     pin_ready_o,
    input  logic                             [            SlotW-1:0] pin_slot_i,
    input  logic                             [  Cfg.BcacheLines-1:0] filled_i,
    // block columns
    input  logic                                                     bcol_valid_i,
    output logic                                                     bcol_ready_o,
    input  irz_pkg::irz_gemm_bcol_t                                  bcol_i,
    // data banks
    output logic                                                     rd_valid_o,
    output logic                             [            SlotW-1:0] rd_slot_o,
    output logic                             [                  1:0] rd_beat_o,
    input  logic                             [irz_pkg::AxiDataW-1:0] rd_data_i,
    // pins released
    output logic                                                     unpin_valid_o,
    output logic                             [            SlotW-1:0] unpin_slot_o,
    // B blocks
    output logic                                                     bblk_valid_o,
    input  logic                                                     bblk_ready_i,
    output irz_pkg::irz_gemm_bblk_t                                  bblk_o,
    output logic                                                     busy_o
);

  import irz_pkg::*;
  import irz_bcache_pkg::*;

  localparam int unsigned OutDepth = 3;
  localparam int unsigned OutCountW = $clog2(OutDepth + 1);
  localparam int unsigned HalfW = RawBlockW / 2;
  localparam int unsigned QuarterW = RawBlockW / 4;
  localparam int unsigned EighthW = RawBlockW / 8;

  // current k-group
  logic                            cur_valid_q;
  logic           [UnitCountW-1:0] cur_units_q;
  logic           [           7:0] cur_offset_q;
  logic           [           3:0] cur_kmask_q;
  logic                            cur_half_q;

  // read stage
  logic                            d_valid_q;
  logic                            d_block_end_q;
  logic           [           1:0] d_part_q;
  logic                            d_zero_q;
  logic           [   BlkDimW-1:0] d_col_q;
  logic                            d_last_q;
  logic           [           3:0] d_kmask_q;
  logic           [  AxiDataW-1:0] low_half_q;

  logic           [           8:0] unit_bytes;
  logic           [           8:0] next_offset;
  logic                            crossing;
  logic                            last_unit;
  logic                            block_end;
  logic                            data_ready;
  logic                            credit;
  logic                            issue;
  logic                            out_push;
  irz_gemm_bblk_t                  out_data;
  logic           [ OutCountW-1:0] out_count;
  logic                            out_in_ready;

  assign unit_bytes = 9'd16 << unit_shift_i;
  assign next_offset = {1'b0, cur_offset_q} + unit_bytes;
  assign crossing = next_offset[8];
  assign last_unit = (cur_units_q == UnitCountW'(1));
  assign block_end = !fp64_i || cur_half_q;
  assign data_ready = symbolic_i || (pin_valid_i && filled_i[pin_slot_i]);
  assign credit = (OutCountW'(out_count) + OutCountW'(d_valid_q)) < OutCountW'(OutDepth);
  assign issue = cur_valid_q && bcol_valid_i && data_ready && credit && !clear_i;

  // the pin of a line is released with the last unit read from it for this k-group
  assign pin_ready_o = issue && !symbolic_i && (crossing || last_unit);
  assign unpin_valid_o = pin_ready_o;
  assign unpin_slot_o = pin_slot_i;

  assign rd_valid_o = issue && !symbolic_i;
  assign rd_slot_o = pin_slot_i;
  assign rd_beat_o = cur_offset_q[7:6];

  assign bcol_ready_o = issue && block_end;
  assign dgrp_ready_o = !clear_i && (!cur_valid_q || (issue && last_unit));

  // unit walk
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cur_valid_q <= 1'b0;
    end else if (clear_i) begin
      cur_valid_q <= 1'b0;
    end else if (dgrp_ready_o) begin
      cur_valid_q <= dgrp_valid_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (dgrp_ready_o && dgrp_valid_i) begin
      cur_units_q  <= dgrp_i.unit_count;
      cur_offset_q <= dgrp_i.offset;
      cur_kmask_q  <= dgrp_i.kmask;
      cur_half_q   <= 1'b0;
    end else if (issue) begin
      cur_units_q  <= cur_units_q - 1'b1;
      cur_offset_q <= next_offset[7:0];
      cur_half_q   <= fp64_i && !cur_half_q;
    end
  end

  // read stage
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      d_valid_q <= 1'b0;
    end else if (clear_i) begin
      d_valid_q <= 1'b0;
    end else begin
      d_valid_q <= issue;
    end
  end

  always_ff @(posedge clk_i) begin
    if (issue) begin
      d_block_end_q <= block_end;
      d_part_q <= cur_offset_q[5:4];
      d_zero_q <= symbolic_i;
      d_col_q <= bcol_i.col;
      d_last_q <= bcol_i.last;
      d_kmask_q <= cur_kmask_q;
    end
    if (d_valid_q && !d_block_end_q) begin
      low_half_q <= rd_data_i;
    end
  end

  // block from the beat; narrow types take their part of the beat into the low bits
  always_comb begin
    out_data.col = d_col_q;
    out_data.kmask = d_kmask_q;
    out_data.last = d_last_q;
    out_data.b = '0;
    if (!d_zero_q) begin
      if (fp64_i) begin
        out_data.b = {rd_data_i, low_half_q};
      end else if (unit_shift_i == 2'd2) begin
        out_data.b[HalfW-1:0] = rd_data_i;
      end else if (unit_shift_i == 2'd1) begin
        out_data.b[QuarterW-1:0] = rd_data_i[d_part_q[1]*QuarterW+:QuarterW];
      end else begin
        out_data.b[EighthW-1:0] = rd_data_i[d_part_q*EighthW+:EighthW];
      end
    end
  end

  assign out_push = d_valid_q && d_block_end_q && !clear_i;

  irz_fifo #(
      .T    (irz_gemm_bblk_t),
      .Depth(OutDepth)
  ) u_out (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (clear_i),
      .in_valid_i (out_push),
      .in_ready_o (out_in_ready),
      .in_data_i  (out_data),
      .out_valid_o(bblk_valid_o),
      .out_ready_i(bblk_ready_i),
      .out_data_o (bblk_o),
      .count_o    (out_count)
  );

  assign busy_o = cur_valid_q || d_valid_q || (out_count != '0);

`ifndef SYNTHESIS
  property p_out_room;
    @(posedge clk_i) disable iff (!rst_ni) out_push |-> out_in_ready;
  endproperty
  assert property (p_out_room);

  property p_kgroup_end;
    @(posedge clk_i) disable iff (!rst_ni || clear_i) issue && block_end |-> bcol_i.last == last_unit;
  endproperty
  assert property (p_kgroup_end);

  property p_units_nonzero;
    @(posedge clk_i) disable iff (!rst_ni || clear_i) cur_valid_q |-> cur_units_q != '0;
  endproperty
  assert property (p_units_nonzero);

  property p_bblk_hold;
    @(posedge clk_i) disable iff (!rst_ni || clear_i)
    bblk_valid_o && !bblk_ready_i |=> bblk_valid_o && $stable(
        bblk_o
    );
  endproperty
  assert property (p_bblk_hold);
`endif

endmodule
