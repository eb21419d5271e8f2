module irz_spmm_out_pack #(
    parameter int unsigned RowDepth = 4,
    localparam int unsigned Rows = 4,
    localparam int unsigned PieceW = 256
) (
    input  logic                               clk_i,
    input  logic                               rst_ni,
    input  logic                               clear_i,
    input  logic                               fp64_i,
    // open beat of each row at the start of the command
    input  logic                               start_i,
    input  irz_pkg::axi_addr_t                 base_i      [Rows],
    input  irz_pkg::axi_addr_t                 step_i,
    // scaled pieces, or a row end that closes every open beat
    input  logic                               in_valid_i,
    input  logic                               in_row_end_i,
    input  logic                  [  Rows-1:0] in_part_i,
    input  logic                  [       5:0] in_offset_i [Rows],
    input  logic                  [       3:0] in_cols_i,
    input  logic                  [  Rows-1:0] in_push_i,
    input  logic                  [PieceW-1:0] in_piece_i  [Rows],
    output logic                  [  Rows-1:0] pop_o,
    output logic                               busy_o,
    // WrSpmvY
    output logic                               wr_valid_o,
    input  logic                               wr_ready_i,
    output irz_pkg::irz_wr_beat_t              wr_o
);

  import irz_pkg::*;

  localparam int unsigned BeatAddrW = AxiAddrW - 6;

  // open beat and queue per element row
  logic [Rows-1:0] queue_valid;
  logic [BeatAddrW-1:0] queue_addr[Rows];
  axi_data_t queue_data[Rows];
  axi_strb_t queue_strb[Rows];

  for (genvar r = 0; r < Rows; r++) begin : g_row
    irz_spmm_out_pack_row #(
        .RowDepth(RowDepth)
    ) u_row (
        .clk_i        (clk_i),
        .rst_ni       (rst_ni),
        .clear_i      (clear_i),
        .fp64_i       (fp64_i),
        .start_i      (start_i),
        .base_i       (base_i[r]),
        .step_i       (step_i),
        .in_valid_i   (in_valid_i),
        .in_row_end_i (in_row_end_i),
        .in_part_i    (in_part_i[r]),
        .in_offset_i  (in_offset_i[r]),
        .in_cols_i    (in_cols_i),
        .in_push_i    (in_push_i[r]),
        .in_piece_i   (in_piece_i[r]),
        .queue_valid_o(queue_valid[r]),
        .pop_i        (pop_o[r]),
        .queue_addr_o (queue_addr[r]),
        .queue_data_o (queue_data[r]),
        .queue_strb_o (queue_strb[r])
    );
  end

  // one beat per cycle to WrSpmvY
  irz_spmm_out_pack_send u_send (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .clear_i      (clear_i),
      .queue_valid_i(queue_valid),
      .queue_addr_i (queue_addr),
      .queue_data_i (queue_data),
      .queue_strb_i (queue_strb),
      .pop_o        (pop_o),
      .busy_o       (busy_o),
      .wr_valid_o   (wr_valid_o),
      .wr_ready_i   (wr_ready_i),
      .wr_o         (wr_o)
  );

endmodule
