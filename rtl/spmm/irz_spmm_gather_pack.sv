module irz_spmm_gather_pack (
    input  logic                                             clk_i,
    input  logic                                             rst_ni,
    input  logic                                             clear_i,
    input  logic                                             halt_i,
    input  logic                                       [1:0] elem_shift_i,
    input  logic                                             plan_valid_i,
    output logic                                             plan_ready_o,
    input  irz_spmm_gather_pkg::irz_spmm_gather_plan_t       plan_i,
    // beats of the four row streams, in request order
    input  logic                                       [3:0] beat_valid_i,
    output logic                                       [3:0] beat_ready_o,
    input  irz_pkg::axi_data_t                               beat_i      [4],
    output logic                                             bblk_valid_o,
    input  logic                                             bblk_ready_i,
    output irz_pkg::irz_gemm_bblk_t                          bblk_o,
    output logic                                             busy_o
);

  import irz_pkg::*;
  import irz_spmm_gather_pkg::*;

  localparam int unsigned PieceW = 4 * 64;
  localparam int unsigned StepW = ByteOffW + 1;

  typedef logic [AccAddrW:0] count_t;

  // current breq
  logic                           active_q;
  logic           [  NumRows-1:0] kmask_q;
  logic           [  NumRows-1:0] final_two_q;
  logic           [ ByteOffW-1:0] offset_q      [NumRows];
  count_t                         left_q;
  logic           [  BlkDimW-1:0] col_q;

  // oldest unfinished beat of each row
  logic           [  NumRows-1:0] older_valid_q;
  axi_data_t                      older_q       [NumRows];

  logic           [    StepW-1:0] step;
  logic                           final_block;
  logic           [  NumRows-1:0] row_ready;
  logic           [  NumRows-1:0] use_older;
  logic           [  NumRows-1:0] use_head;
  logic           [  NumRows-1:0] load_older;
  logic           [   PieceW-1:0] piece         [NumRows];
  logic                           out_room;
  logic                           fire;
  logic                           next;
  logic           [RawBlockW-1:0] block;
  irz_gemm_bblk_t                 out_data;
  logic           [          1:0] out_count;

  assign step = StepW'(4) << elem_shift_i;
  assign final_block = (left_q == count_t'(1));

  // the final piece waits for the next beat only when the row's last column lies in it
  for (genvar r = 0; r < NumRows; r++) begin : gen_row
    logic [StepW-1:0] piece_end;
    logic             crosses;
    logic             ends_beat;

    assign piece_end = StepW'(offset_q[r]) + step;
    assign crosses = piece_end > StepW'(BeatBytes);
    assign ends_beat = piece_end >= StepW'(BeatBytes);

    assign row_ready[r] = !kmask_q[r] || (older_valid_q[r] &&
        (beat_valid_i[r] || !(final_block ? final_two_q[r] : crosses)));
    assign use_older[r] = fire && kmask_q[r] && (final_block || ends_beat);
    assign use_head[r] = fire && kmask_q[r] && final_block && final_two_q[r];
    assign load_older[r] = (!older_valid_q[r] || use_older[r]) && beat_valid_i[r] && !use_head[r];
    assign beat_ready_o[r] = load_older[r] || use_head[r];

    assign piece[r] = PieceW'({beat_i[r], older_q[r]} >> {offset_q[r], 3'd0});

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        older_valid_q[r] <= 1'b0;
      end else if (clear_i) begin
        older_valid_q[r] <= 1'b0;
      end else if (load_older[r]) begin
        older_valid_q[r] <= 1'b1;
      end else if (use_older[r]) begin
        older_valid_q[r] <= 1'b0;
      end
    end

    always_ff @(posedge clk_i) begin
      if (load_older[r]) begin
        older_q[r] <= beat_i[r];
      end
    end
  end

  assign fire = active_q && !halt_i && out_room && (&row_ready);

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
          2'd3: block[256*r+:256] = piece[r][255:0];
          2'd2: block[128*r+:128] = piece[r][127:0];
          2'd1: block[64*r+:64] = piece[r][63:0];
          default: block[32*r+:32] = piece[r][31:0];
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

  assign busy_o = active_q || (|older_valid_q) || (out_count != '0);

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

  property p_head_taken_only_after_older;
    @(posedge clk_i) disable iff (!rst_ni || clear_i)
    use_head != '0 |-> (use_head & ~use_older) == '0;
  endproperty
  assert property (p_head_taken_only_after_older);

  property p_plan_mask;
    @(posedge clk_i) disable iff (!rst_ni || clear_i) plan_valid_i |-> plan_i.col_count != '0;
  endproperty
  assert property (p_plan_mask);
`endif

endmodule
