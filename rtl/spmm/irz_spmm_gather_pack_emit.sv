module irz_spmm_gather_pack_emit #(
    localparam int unsigned Rows = irz_spmm_gather_pkg::NumRows,
    localparam int unsigned PieceW = 4 * 64,
    localparam int unsigned OffsetW = irz_spmm_gather_pkg::ByteOffW,
    localparam int unsigned StepW = OffsetW + 1
) (
    input  logic                                                     clk_i,
    input  logic                                                     rst_ni,
    input  logic                                                     clear_i,
    input  logic                                                     halt_i,
    input  logic                                       [        1:0] elem_shift_i,
    input  logic                                                     plan_valid_i,
    output logic                                                     plan_ready_o,
    input  irz_spmm_gather_pkg::irz_spmm_gather_plan_t               plan_i,
    // state of the current breq, to the rows
    output logic                                       [   Rows-1:0] kmask_o,
    output logic                                       [   Rows-1:0] final_two_o,
    output logic                                       [OffsetW-1:0] offset_o     [Rows],
    output logic                                       [  StepW-1:0] step_o,
    output logic                                                     final_block_o,
    output logic                                                     fire_o,
    // pieces of the rows
    input  logic                                       [   Rows-1:0] row_ready_i,
    input  logic                                       [   Rows-1:0] older_valid_i,
    input  logic                                       [ PieceW-1:0] piece_i      [Rows],
    output logic                                                     bblk_valid_o,
    input  logic                                                     bblk_ready_i,
    output irz_pkg::irz_gemm_bblk_t                                  bblk_o,
    output logic                                                     busy_o
);

  import irz_pkg::*;
  import irz_spmm_gather_pkg::*;

  typedef logic [AccAddrW:0] count_t;

  // current breq
  logic                           active_q;
  logic           [  NumRows-1:0] kmask_q;
  logic           [  NumRows-1:0] final_two_q;
  logic           [ ByteOffW-1:0] offset_q    [NumRows];
  count_t                         left_q;
  logic           [  BlkDimW-1:0] col_q;

  logic           [    StepW-1:0] step;
  logic                           final_block;
  logic                           out_room;
  logic                           fire;
  logic                           next;
  logic           [RawBlockW-1:0] block;
  irz_gemm_bblk_t                 out_data;
  logic           [          1:0] out_count;

  assign step = StepW'(4) << elem_shift_i;
  assign final_block = (left_q == count_t'(1));

  // breq state to the rows
  assign kmask_o = kmask_q;
  assign final_two_o = final_two_q;
  assign offset_o = offset_q;
  assign step_o = step;
  assign final_block_o = final_block;
  assign fire_o = fire;

  assign fire = active_q && !halt_i && out_room && (&row_ready_i);

  // the next plan is taken with the final block, so breqs follow without a gap
  assign next = (!active_q || (fire && final_block)) && plan_valid_i;
  assign plan_ready_o = next;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      active_q <= 1'b0;
      kmask_q <= '0;
      final_two_q <= '0;
      left_q <= '0;
      col_q <= '0;
      for (int r = 0; r < NumRows; r++) begin
        offset_q[r] <= '0;
      end
    end else if (clear_i) begin
      active_q <= 1'b0;
    end else if (next) begin
      active_q <= 1'b1;
      kmask_q <= plan_i.kmask;
      final_two_q <= plan_i.final_two;
      left_q <= plan_i.col_count;
      col_q <= plan_i.col_first;
      for (int r = 0; r < NumRows; r++) begin
        offset_q[r] <= plan_i.offset[r];
      end
    end else if (fire) begin
      active_q <= !final_block;
      left_q <= left_q - 1'b1;
      col_q <= col_q + 1'b1;
      for (int r = 0; r < NumRows; r++) begin
        offset_q[r] <= offset_q[r] + step[ByteOffW-1:0];
      end
    end
  end

  // rows of 4 elements packed from the low bits, rows at or beyond k as zero
  always_comb begin
    block = '0;
    for (int r = 0; r < NumRows; r++) begin
      if (kmask_q[r]) begin
        case (elem_shift_i)
          2'd3: block[256*r+:256] = piece_i[r][255:0];
          2'd2: block[128*r+:128] = piece_i[r][127:0];
          2'd1: block[64*r+:64] = piece_i[r][63:0];
          default: block[32*r+:32] = piece_i[r][31:0];
        endcase
      end
    end
  end

  assign out_data = '{b: block, col: col_q, kmask: kmask_q, last: final_block};

  irz_fifo #(
      .T    (irz_gemm_bblk_t),
      .Depth(2)
  ) u_out (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (clear_i),
      .in_valid_i (fire),
      .in_ready_o (out_room),
      .in_data_i  (out_data),
      .out_valid_o(bblk_valid_o),
      .out_ready_i(bblk_ready_i),
      .out_data_o (bblk_o),
      .count_o    (out_count)
  );

  assign busy_o = active_q || (|older_valid_i) || (out_count != '0);

`ifndef SYNTHESIS
  property p_bblk_hold;
    @(posedge clk_i) disable iff (!rst_ni || clear_i)
    bblk_valid_o && !bblk_ready_i |=> bblk_valid_o && $stable(
        bblk_o
    );
  endproperty
  assert property (p_bblk_hold);

  property p_plan_hold;
    @(posedge clk_i) disable iff (!rst_ni || clear_i)
    plan_valid_i && !plan_ready_o |=> plan_valid_i && $stable(
        plan_i
    );
  endproperty
  assert property (p_plan_hold);

  property p_active_has_blocks;
    @(posedge clk_i) disable iff (!rst_ni) active_q |-> left_q != '0;
  endproperty
  assert property (p_active_has_blocks);

  property p_plan_mask;
    @(posedge clk_i) disable iff (!rst_ni || clear_i) plan_valid_i |-> plan_i.col_count != '0;
  endproperty
  assert property (p_plan_mask);
`endif

endmodule
