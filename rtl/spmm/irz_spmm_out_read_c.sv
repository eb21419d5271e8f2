module irz_spmm_out_read_c #(
    localparam int unsigned Rows = 4,
    localparam int unsigned PieceW = 256,
    localparam int unsigned BytesW = irz_pkg::DimW + 4,
    localparam int unsigned RowCountW = irz_pkg::BlkDimW + 1,
    localparam int unsigned OffsetW = $clog2(irz_pkg::BeatBytes)
) (
    input  logic                                 clk_i,
    input  logic                                 rst_ni,
    input  logic                                 clear_i,
    // walk of old C, one walker per element row of a block row
    input  logic                                 start_i,
    input  irz_pkg::axi_addr_t                   base_i        [Rows],
    input  irz_pkg::axi_addr_t                   step_i,
    input  logic                 [   BytesW-1:0] bytes_i,
    input  logic                 [RowCountW-1:0] rows_i        [Rows],
    output logic                                 busy_o,
    // RdYOld
    output logic                                 rd_req_valid_o,
    input  logic                                 rd_req_ready_i,
    output irz_pkg::irz_rd_req_t                 rd_req_o,
    input  logic                                 rd_rsp_valid_i,
    output logic                                 rd_rsp_ready_o,
    // a burst with an error is used as it comes, because the read engine reports it and kill follows
    // verilator lint_off UNUSEDSIGNAL
    input  irz_pkg::irz_rd_rsp_t                 rd_rsp_i,
    // verilator lint_on UNUSEDSIGNAL
    // old piece of each row for the block being issued
    input  logic                 [     Rows-1:0] need_i,
    input  logic                 [  OffsetW-1:0] offset_i      [Rows],
    input  logic                 [    OffsetW:0] end_i         [Rows],
    output logic                 [     Rows-1:0] ready_o,
    input  logic                                 take_i,
    input  logic                                 row_end_i,
    output logic                 [   PieceW-1:0] piece_o       [Rows]
);

  import irz_pkg::*;

  localparam int unsigned Depth = 64;
  localparam int unsigned FillW = $clog2(Depth + 1);

  logic [Rows-1:0] beat_valid;
  logic [Rows-1:0] pop;
  logic [Rows-1:0] fifo_in_ready;
  logic [FillW-1:0] fifo_count[Rows];

  // walkers, requests and the order of returned bursts
  irz_spmm_out_read_c_walk #(
      .Depth(Depth)
  ) u_walk (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .clear_i       (clear_i),
      .start_i       (start_i),
      .base_i        (base_i),
      .step_i        (step_i),
      .bytes_i       (bytes_i),
      .rows_i        (rows_i),
      .busy_o        (busy_o),
      .rd_req_valid_o(rd_req_valid_o),
      .rd_req_ready_i(rd_req_ready_i),
      .rd_req_o      (rd_req_o),
      .rd_rsp_valid_i(rd_rsp_valid_i),
      .rd_rsp_ready_o(rd_rsp_ready_o),
      .rd_rsp_last_i (rd_rsp_i.last),
      .beat_valid_o  (beat_valid),
      .pop_i         (pop),
      .fifo_ready_i  (fifo_in_ready),
      .fifo_count_i  (fifo_count)
  );

  // returned beats and the old piece of each row
  for (genvar w = 0; w < Rows; w++) begin : g_row
    irz_spmm_out_read_c_row #(
        .Depth(Depth)
    ) u_row (
        .clk_i       (clk_i),
        .rst_ni      (rst_ni),
        .clear_i     (clear_i),
        .beat_valid_i(beat_valid[w]),
        .beat_ready_o(fifo_in_ready[w]),
        .beat_i      (rd_rsp_i.data),
        .count_o     (fifo_count[w]),
        .pop_o       (pop[w]),
        .need_i      (need_i[w]),
        .offset_i    (offset_i[w]),
        .end_i       (end_i[w]),
        .ready_o     (ready_o[w]),
        .take_i      (take_i),
        .row_end_i   (row_end_i),
        .piece_o     (piece_o[w])
    );
  end

endmodule
