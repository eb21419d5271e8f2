module irz_spmm_out_read_c_row #(
    parameter  int unsigned Depth   = 64,
    localparam int unsigned PieceW  = 256,
    localparam int unsigned OffsetW = $clog2(irz_pkg::BeatBytes),
    localparam int unsigned FillW   = $clog2(Depth + 1)
) (
    input  logic                             clk_i,
    input  logic                             rst_ni,
    input  logic                             clear_i,
    // returned beats of this row
    input  logic                             beat_valid_i,
    output logic                             beat_ready_o,
    input  irz_pkg::axi_data_t               beat_i,
    output logic               [  FillW-1:0] count_o,
    output logic                             pop_o,
    // old piece for the block being issued
    input  logic                             need_i,
    input  logic               [OffsetW-1:0] offset_i,
    input  logic               [  OffsetW:0] end_i,
    output logic                             ready_o,
    input  logic                             take_i,
    input  logic                             row_end_i,
    output logic               [ PieceW-1:0] piece_o
);

  import irz_pkg::*;

  localparam logic [OffsetW:0] OneBeat = (OffsetW + 1)'(BeatBytes);

  logic head_valid;
  axi_data_t head;

  irz_fifo_ram #(
      .T    (axi_data_t),
      .Depth(Depth)
  ) u_beats (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (clear_i),
      .in_valid_i (beat_valid_i),
      .in_ready_o (beat_ready_o),
      .in_data_i  (beat_i),
      .out_valid_o(head_valid),
      .out_ready_i(pop_o),
      .out_data_o (head),
      .count_o    (count_o)
  );

  // the beat under the row position, and the piece taken from it and the next
  logic held_q;
  axi_data_t held_data_q;
  logic straddle;
  logic preload;
  axi_data_t low;
  logic [2*AxiDataW-1:0] pair;

  assign straddle = end_i > OneBeat;
  assign preload = need_i & ~held_q & straddle & head_valid;
  assign ready_o = ~need_i | (held_q ? (~straddle | head_valid) : (~straddle & head_valid));
  assign low = held_q ? held_data_q : head;
  assign pair = {head, low};
  assign piece_o = PieceW'(pair >> {offset_i, 3'd0});
  assign pop_o = ~clear_i & (preload | (take_i & need_i & (held_q ? straddle : 1'b1)));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      held_q <= 1'b0;
    end else if (clear_i) begin
      held_q <= 1'b0;
    end else if (take_i && row_end_i) begin
      held_q <= 1'b0;
    end else if (preload) begin
      held_q <= 1'b1;
    end else if (take_i && need_i) begin
      held_q <= (end_i[OffsetW-1:0] != '0);
    end
  end

  always_ff @(posedge clk_i) begin
    if (pop_o) begin
      held_data_q <= head;
    end
  end

`ifndef SYNTHESIS
  pop_only_head_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni || clear_i) pop_o |-> head_valid);
  take_when_ready_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni || clear_i)
      take_i && need_i |-> ready_o && !preload);
`endif

endmodule
