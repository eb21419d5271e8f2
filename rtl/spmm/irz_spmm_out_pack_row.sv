module irz_spmm_out_pack_row #(
    parameter int unsigned RowDepth = 4,
    localparam int unsigned PieceW = 256,
    localparam int unsigned PieceBytes = PieceW / 8,
    localparam int unsigned BeatAddrW = irz_pkg::AxiAddrW - 6
) (
    input  logic                               clk_i,
    input  logic                               rst_ni,
    input  logic                               clear_i,
    input  logic                               fp64_i,
    input  logic                               start_i,
    input  irz_pkg::axi_addr_t                 base_i,
    input  irz_pkg::axi_addr_t                 step_i,
    input  logic                               in_valid_i,
    input  logic                               in_row_end_i,
    input  logic                               in_part_i,
    input  logic               [          5:0] in_offset_i,
    input  logic               [          3:0] in_cols_i,
    input  logic                               in_push_i,
    input  logic               [   PieceW-1:0] in_piece_i,
    output logic                               queue_valid_o,
    input  logic                               pop_i,
    output logic               [BeatAddrW-1:0] queue_addr_o,
    output irz_pkg::axi_data_t                 queue_data_o,
    output irz_pkg::axi_strb_t                 queue_strb_o
);

  import irz_pkg::*;

  typedef struct packed {
    logic [BeatAddrW-1:0] addr;
    axi_data_t            data;
    axi_strb_t            strb;
  } beat_t;

  logic [BeatAddrW-1:0] open_addr_q;
  axi_data_t open_data_q;
  axi_strb_t open_strb_q;
  axi_addr_t row_base_q;
  logic push;
  beat_t push_beat;
  logic queue_ready;
  beat_t queue_head;
  // the issue stage keeps its own count of every queue
  // verilator lint_off UNUSEDSIGNAL
  logic [$clog2(RowDepth+1)-1:0] queue_count;
  // verilator lint_on UNUSEDSIGNAL

  logic [PieceBytes-1:0] piece_strb;
  logic [2*AxiStrbW-1:0] window_strb;
  logic [2*AxiDataW-1:0] window_data;
  logic [2*AxiDataW-1:0] window_mask;
  axi_addr_t next_base;

  // bytes of the in-range elements of a piece
  always_comb begin
    for (int b = 0; b < PieceBytes; b++) begin
      piece_strb[b] = fp64_i ? in_cols_i[b/8] : ((b < 16) && in_cols_i[(b/4)%4]);
    end
  end

  // piece placed at its byte offset
  assign window_strb = (2 * AxiStrbW)'(piece_strb) << in_offset_i;
  always_comb begin
    for (int b = 0; b < 2 * AxiStrbW; b++) begin
      window_mask[8*b+:8] = {8{window_strb[b]}};
    end
  end
  assign window_data = ((2 * AxiDataW)'(in_piece_i) << {in_offset_i, 3'd0}) & window_mask;
  assign next_base = row_base_q + step_i;

  // open beat
  assign push = in_valid_i & in_push_i & (in_row_end_i | in_part_i) & ~clear_i;
  always_comb begin
    push_beat.addr = open_addr_q;
    if (in_row_end_i) begin
      push_beat.data = open_data_q;
      push_beat.strb = open_strb_q;
    end else begin
      push_beat.data = open_data_q | window_data[AxiDataW-1:0];
      push_beat.strb = open_strb_q | window_strb[AxiStrbW-1:0];
    end
  end

  always_ff @(posedge clk_i) begin
    if (start_i) begin
      row_base_q  <= base_i;
      open_addr_q <= base_i[AxiAddrW-1:6];
      open_data_q <= '0;
      open_strb_q <= '0;
    end else if (in_valid_i && in_row_end_i) begin
      row_base_q  <= next_base;
      open_addr_q <= next_base[AxiAddrW-1:6];
      open_data_q <= '0;
      open_strb_q <= '0;
    end else if (in_valid_i && in_part_i) begin
      if (in_push_i) begin
        open_addr_q <= open_addr_q + 1'b1;
        open_data_q <= window_data[AxiDataW+:AxiDataW];
        open_strb_q <= window_strb[AxiStrbW+:AxiStrbW];
      end else begin
        open_data_q <= open_data_q | window_data[AxiDataW-1:0];
        open_strb_q <= open_strb_q | window_strb[AxiStrbW-1:0];
      end
    end
  end

  // finished beats
  irz_fifo #(
      .T    (beat_t),
      .Depth(RowDepth)
  ) u_queue (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (clear_i),
      .in_valid_i (push),
      .in_ready_o (queue_ready),
      .in_data_i  (push_beat),
      .out_valid_o(queue_valid_o),
      .out_ready_i(pop_i),
      .out_data_o (queue_head),
      .count_o    (queue_count)
  );

  assign queue_addr_o = queue_head.addr;
  assign queue_data_o = queue_head.data;
  assign queue_strb_o = queue_head.strb;

`ifndef SYNTHESIS
  // the issue stage predicted every push from the same offsets
  push_when_beat_ends_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni || clear_i)
      in_valid_i && !in_row_end_i && in_part_i |->
      in_push_i == (window_strb[AxiStrbW+:AxiStrbW] != '0 || window_strb[AxiStrbW-1]));
  push_when_open_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni || clear_i)
      in_valid_i && in_row_end_i |-> in_push_i == (open_strb_q != '0));
  queue_has_room_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni || clear_i) push |-> queue_ready);
`endif

endmodule
