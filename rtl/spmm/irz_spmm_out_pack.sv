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
  localparam int unsigned PieceBytes = PieceW / 8;
  localparam int unsigned RowW = $clog2(Rows);

  typedef struct packed {
    logic [BeatAddrW-1:0] addr;
    axi_data_t            data;
    axi_strb_t            strb;
  } beat_t;

  // bytes of the in-range elements of a piece
  logic [PieceBytes-1:0] piece_strb;

  always_comb begin
    for (int b = 0; b < PieceBytes; b++) begin
      piece_strb[b] = fp64_i ? in_cols_i[b/8] : ((b < 16) && in_cols_i[(b/4)%4]);
    end
  end

  // open beat per element row
  logic [BeatAddrW-1:0] open_addr_q[Rows];
  axi_data_t open_data_q[Rows];
  axi_strb_t open_strb_q[Rows];
  axi_addr_t row_base_q[Rows];
  logic [Rows-1:0] push;
  beat_t push_beat[Rows];
  logic [Rows-1:0] queue_ready;
  logic [Rows-1:0] queue_valid;
  beat_t queue_head[Rows];
  // the issue stage keeps its own count of every queue
  // verilator lint_off UNUSEDSIGNAL
  logic [$clog2(RowDepth+1)-1:0] queue_count[Rows];
  // verilator lint_on UNUSEDSIGNAL

  for (genvar r = 0; r < Rows; r++) begin : g_row
    logic [2*AxiStrbW-1:0] window_strb;
    logic [2*AxiDataW-1:0] window_data;
    logic [2*AxiDataW-1:0] window_mask;
    axi_addr_t next_base;

    assign window_strb = (2 * AxiStrbW)'(piece_strb) << in_offset_i[r];
    always_comb begin
      for (int b = 0; b < 2 * AxiStrbW; b++) begin
        window_mask[8*b+:8] = {8{window_strb[b]}};
      end
    end
    assign window_data = ((2 * AxiDataW)'(in_piece_i[r]) << {in_offset_i[r], 3'd0}) & window_mask;
    assign next_base = row_base_q[r] + step_i;

    assign push[r] = in_valid_i & in_push_i[r] & (in_row_end_i | in_part_i[r]) & ~clear_i;
    always_comb begin
      push_beat[r].addr = open_addr_q[r];
      if (in_row_end_i) begin
        push_beat[r].data = open_data_q[r];
        push_beat[r].strb = open_strb_q[r];
      end else begin
        push_beat[r].data = open_data_q[r] | window_data[AxiDataW-1:0];
        push_beat[r].strb = open_strb_q[r] | window_strb[AxiStrbW-1:0];
      end
    end

    always_ff @(posedge clk_i) begin
      if (start_i) begin
        row_base_q[r]  <= base_i[r];
        open_addr_q[r] <= base_i[r][AxiAddrW-1:6];
        open_data_q[r] <= '0;
        open_strb_q[r] <= '0;
      end else if (in_valid_i && in_row_end_i) begin
        row_base_q[r]  <= next_base;
        open_addr_q[r] <= next_base[AxiAddrW-1:6];
        open_data_q[r] <= '0;
        open_strb_q[r] <= '0;
      end else if (in_valid_i && in_part_i[r]) begin
        if (in_push_i[r]) begin
          open_addr_q[r] <= open_addr_q[r] + 1'b1;
          open_data_q[r] <= window_data[AxiDataW+:AxiDataW];
          open_strb_q[r] <= window_strb[AxiStrbW+:AxiStrbW];
        end else begin
          open_data_q[r] <= open_data_q[r] | window_data[AxiDataW-1:0];
          open_strb_q[r] <= open_strb_q[r] | window_strb[AxiStrbW-1:0];
        end
      end
    end

    irz_fifo #(
        .T    (beat_t),
        .Depth(RowDepth)
    ) u_queue (
        .clk_i      (clk_i),
        .rst_ni     (rst_ni),
        .flush_i    (clear_i),
        .in_valid_i (push[r]),
        .in_ready_o (queue_ready[r]),
        .in_data_i  (push_beat[r]),
        .out_valid_o(queue_valid[r]),
        .out_ready_i(pop_o[r]),
        .out_data_o (queue_head[r]),
        .count_o    (queue_count[r])
    );

`ifndef SYNTHESIS
    // the issue stage predicted every push from the same offsets
    push_when_beat_ends_a :
    assert property (@(posedge clk_i) disable iff (!rst_ni || clear_i)
        in_valid_i && !in_row_end_i && in_part_i[r] |->
        in_push_i[r] == (window_strb[AxiStrbW+:AxiStrbW] != '0 || window_strb[AxiStrbW-1]));
    push_when_open_a :
    assert property (@(posedge clk_i) disable iff (!rst_ni || clear_i)
        in_valid_i && in_row_end_i |-> in_push_i[r] == (open_strb_q[r] != '0));
    queue_has_room_a :
    assert property (@(posedge clk_i) disable iff (!rst_ni || clear_i) push[r] |-> queue_ready[r]);
`endif
  end

  // one beat per cycle from the row queues
  logic [Rows-1:0] grant;
  logic [RowW-1:0] grant_idx;
  logic out_free;
  logic send;

  assign out_free = ~wr_valid_o | wr_ready_i;
  assign send = (|queue_valid) & out_free & ~clear_i;
  assign pop_o = send ? grant : '0;

  irz_rr_arb #(
      .N(Rows)
  ) u_arb (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .req_i      (queue_valid),
      .grant_o    (grant),
      .grant_idx_o(grant_idx),
      .advance_i  (send)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wr_valid_o <= 1'b0;
      wr_o <= '0;
    end else if (clear_i) begin
      wr_valid_o <= 1'b0;
    end else if (send) begin
      wr_valid_o <= 1'b1;
      wr_o <= '{
          addr: {queue_head[grant_idx].addr, 6'd0},
          len: 2'd0,
          region: RegionOut0,
          data: queue_head[grant_idx].data,
          strb: queue_head[grant_idx].strb,
          last: 1'b1
      };
    end else if (wr_ready_i) begin
      wr_valid_o <= 1'b0;
    end
  end

  assign busy_o = (|queue_valid) | wr_valid_o;

`ifndef SYNTHESIS
  wr_hold_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni || clear_i)
      wr_valid_o && !wr_ready_i |=> wr_valid_o && $stable(
      wr_o
  ));
  no_empty_write_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) wr_valid_o |-> wr_o.strb != '0);
`endif

endmodule
