module irz_spmm_gather_pack_row #(
    localparam int unsigned PieceW  = 4 * 64,
    localparam int unsigned OffsetW = irz_spmm_gather_pkg::ByteOffW,
    localparam int unsigned StepW   = OffsetW + 1
) (
    input  logic                             clk_i,
    input  logic                             rst_ni,
    input  logic                             clear_i,
    // row state of the current breq
    input  logic                             kmask_i,
    input  logic                             final_two_i,
    input  logic               [OffsetW-1:0] offset_i,
    input  logic               [  StepW-1:0] step_i,
    input  logic                             final_block_i,
    input  logic                             fire_i,
    output logic                             ready_o,
    // beats of the row stream, in request order
    input  logic                             beat_valid_i,
    output logic                             beat_ready_o,
    input  irz_pkg::axi_data_t               beat_i,
    output logic                             older_valid_o,
    output logic               [ PieceW-1:0] piece_o
);

  import irz_pkg::*;

  // oldest unfinished beat
  logic                  older_valid_q;
  axi_data_t             older_q;

  logic      [StepW-1:0] piece_end;
  logic                  crosses;
  logic                  ends_beat;
  logic                  use_older;
  logic                  use_head;
  logic                  load_older;

  // the final piece waits for the next beat only when the row's last column lies in it
  assign piece_end = StepW'(offset_i) + step_i;
  assign crosses = piece_end > StepW'(BeatBytes);
  assign ends_beat = piece_end >= StepW'(BeatBytes);

  assign ready_o = !kmask_i || (older_valid_q &&
      (beat_valid_i || !(final_block_i ? final_two_i : crosses)));
  assign use_older = fire_i && kmask_i && (final_block_i || ends_beat);
  assign use_head = fire_i && kmask_i && final_block_i && final_two_i;
  assign load_older = (!older_valid_q || use_older) && beat_valid_i && !use_head;
  assign beat_ready_o = load_older || use_head;

  assign piece_o = PieceW'({beat_i, older_q} >> {offset_i, 3'd0});
  assign older_valid_o = older_valid_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      older_valid_q <= 1'b0;
    end else if (clear_i) begin
      older_valid_q <= 1'b0;
    end else if (load_older) begin
      older_valid_q <= 1'b1;
    end else if (use_older) begin
      older_valid_q <= 1'b0;
    end
  end

  always_ff @(posedge clk_i) begin
    if (load_older) begin
      older_q <= beat_i;
    end
  end

`ifndef SYNTHESIS
  property p_head_taken_only_after_older;
    @(posedge clk_i) disable iff (!rst_ni || clear_i) use_head |-> use_older;
  endproperty
  assert property (p_head_taken_only_after_older);
`endif

endmodule
