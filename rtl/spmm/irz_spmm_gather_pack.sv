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

  logic [ NumRows-1:0] kmask;
  logic [ NumRows-1:0] final_two;
  logic [ByteOffW-1:0] offset      [NumRows];
  logic [   StepW-1:0] step;
  logic                final_block;
  logic                fire;
  logic [ NumRows-1:0] row_ready;
  logic [ NumRows-1:0] older_valid;
  logic [  PieceW-1:0] piece       [NumRows];

  // breq state, block assembly and the bblk queue
  irz_spmm_gather_pack_emit u_emit (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .clear_i      (clear_i),
      .halt_i       (halt_i),
      .elem_shift_i (elem_shift_i),
      .plan_valid_i (plan_valid_i),
      .plan_ready_o (plan_ready_o),
      .plan_i       (plan_i),
      .kmask_o      (kmask),
      .final_two_o  (final_two),
      .offset_o     (offset),
      .step_o       (step),
      .final_block_o(final_block),
      .fire_o       (fire),
      .row_ready_i  (row_ready),
      .older_valid_i(older_valid),
      .piece_i      (piece),
      .bblk_valid_o (bblk_valid_o),
      .bblk_ready_i (bblk_ready_i),
      .bblk_o       (bblk_o),
      .busy_o       (busy_o)
  );

  // oldest unfinished beat of each row, and the piece at the row offset
  for (genvar r = 0; r < NumRows; r++) begin : gen_row
    irz_spmm_gather_pack_row u_row (
        .clk_i        (clk_i),
        .rst_ni       (rst_ni),
        .clear_i      (clear_i),
        .kmask_i      (kmask[r]),
        .final_two_i  (final_two[r]),
        .offset_i     (offset[r]),
        .step_i       (step),
        .final_block_i(final_block),
        .fire_i       (fire),
        .ready_o      (row_ready[r]),
        .beat_valid_i (beat_valid_i[r]),
        .beat_ready_o (beat_ready_o[r]),
        .beat_i       (beat_i[r]),
        .older_valid_o(older_valid[r]),
        .piece_o      (piece[r])
    );
  end

endmodule
