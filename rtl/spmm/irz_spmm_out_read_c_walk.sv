module irz_spmm_out_read_c_walk #(
    parameter int unsigned Depth = 64,
    localparam int unsigned Rows = 4,
    localparam int unsigned BytesW = irz_pkg::DimW + 4,
    localparam int unsigned RowCountW = irz_pkg::BlkDimW + 1,
    localparam int unsigned OffsetW = $clog2(irz_pkg::BeatBytes),
    localparam int unsigned FillW = $clog2(Depth + 1)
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
    input  logic                                 rd_rsp_last_i,
    // beat buffers of the rows
    output logic                 [     Rows-1:0] beat_valid_o,
    input  logic                 [     Rows-1:0] pop_i,
    // buffer state, read only by the assertions
    input  logic                 [     Rows-1:0] fifo_ready_i,
    input  logic                 [    FillW-1:0] fifo_count_i  [Rows]
);

  import irz_pkg::*;

  localparam int unsigned OrderDepth = 32;
  localparam int unsigned OrderCountW = $clog2(OrderDepth + 1);
  localparam int unsigned RowW = $clog2(Rows);
  localparam int unsigned BeatAddrW = AxiAddrW - OffsetW;
  localparam int unsigned GranuleBeatW = $clog2(GranuleBytes / BeatBytes);
  localparam int unsigned BurstW = $clog2(MaxBurstBeats + 1);
  localparam int unsigned RemW = BytesW - 5;

  typedef enum logic [1:0] {
    WalkIdle,
    WalkLoad,
    WalkRun
  } walk_e;

  // walkers
  walk_e walk_q[Rows];
  axi_addr_t row_base_q[Rows];
  logic [BeatAddrW-1:0] beat_q[Rows];
  logic [RemW-1:0] remain_q[Rows];
  logic [RowCountW-1:0] rows_left_q[Rows];
  logic [BytesW-1:0] span[Rows];
  logic [FillW-1:0] reserved_q[Rows];
  logic [BurstW-1:0] burst[Rows];
  logic [Rows-1:0] want;
  logic [Rows-1:0] grant;
  logic [RowW-1:0] grant_idx;
  logic order_ready;
  logic req_free;
  logic issue;

  assign req_free = ~rd_req_valid_o | rd_req_ready_i;

  for (genvar w = 0; w < Rows; w++) begin : g_want
    logic [BurstW-1:0] to_granule;

    // up to four beats, never past the granule or the end of the element row
    assign to_granule = BurstW'(MaxBurstBeats) - BurstW'(beat_q[w][GranuleBeatW-1:0]);
    assign burst[w] = (remain_q[w] < RemW'(to_granule)) ? BurstW'(remain_q[w]) : to_granule;
    assign want[w] = (walk_q[w] == WalkRun) & ((32'(reserved_q[w]) + 32'(burst[w])) <= Depth);

    // row span from its first beat, rounded up to whole beats
    assign span[w] = BytesW'(row_base_q[w][OffsetW-1:0]) + bytes_i + BytesW'(BeatBytes - 1);
  end

  irz_rr_arb #(
      .N(Rows)
  ) u_arb (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .req_i      (want),
      .grant_o    (grant),
      .grant_idx_o(grant_idx),
      .advance_i  (issue)
  );

  assign issue = (|want) & req_free & order_ready & ~clear_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int w = 0; w < Rows; w++) begin
        walk_q[w] <= WalkIdle;
        row_base_q[w] <= '0;
        beat_q[w] <= '0;
        remain_q[w] <= '0;
        rows_left_q[w] <= '0;
      end
    end else if (clear_i) begin
      for (int w = 0; w < Rows; w++) begin
        walk_q[w] <= WalkIdle;
      end
    end else if (start_i) begin
      for (int w = 0; w < Rows; w++) begin
        walk_q[w] <= (rows_i[w] != '0) ? WalkLoad : WalkIdle;
        row_base_q[w] <= base_i[w];
        rows_left_q[w] <= rows_i[w];
      end
    end else begin
      for (int w = 0; w < Rows; w++) begin
        case (walk_q[w])
          WalkLoad: begin
            beat_q[w]   <= row_base_q[w][AxiAddrW-1:OffsetW];
            remain_q[w] <= RemW'(span[w] >> OffsetW);
            walk_q[w]   <= WalkRun;
          end
          WalkRun: begin
            if (issue && grant[w]) begin
              beat_q[w]   <= beat_q[w] + BeatAddrW'(burst[w]);
              remain_q[w] <= remain_q[w] - RemW'(burst[w]);
              if (remain_q[w] == RemW'(burst[w])) begin
                rows_left_q[w] <= rows_left_q[w] - 1'b1;
                row_base_q[w] <= row_base_q[w] + step_i;
                walk_q[w] <= (rows_left_q[w] == RowCountW'(1)) ? WalkIdle : WalkLoad;
              end
            end
          end
          default: ;
        endcase
      end
    end
  end

  // beats reserved per row, from the request until the piece that uses them is taken
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int w = 0; w < Rows; w++) begin
        reserved_q[w] <= '0;
      end
    end else if (clear_i) begin
      for (int w = 0; w < Rows; w++) begin
        reserved_q[w] <= '0;
      end
    end else begin
      for (int w = 0; w < Rows; w++) begin
        reserved_q[w] <= reserved_q[w] + ((issue && grant[w]) ? FillW'(burst[w]) : '0) -
            FillW'(pop_i[w]);
      end
    end
  end

  // request register
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rd_req_valid_o <= 1'b0;
      rd_req_o <= '0;
    end else if (clear_i) begin
      rd_req_valid_o <= 1'b0;
    end else if (issue) begin
      rd_req_valid_o <= 1'b1;
      rd_req_o <= '{
          addr: {beat_q[grant_idx], OffsetW'(0)},
          len: 2'(burst[grant_idx] - BurstW'(1))
      };
    end else if (rd_req_ready_i) begin
      rd_req_valid_o <= 1'b0;
    end
  end

  // responses go to the row named by the oldest burst
  logic order_valid;
  logic [RowW-1:0] order_row;
  // verilator lint_off UNUSEDSIGNAL
  logic [OrderCountW-1:0] order_count;
  // verilator lint_on UNUSEDSIGNAL

  irz_fifo #(
      .T    (logic [RowW-1:0]),
      .Depth(OrderDepth)
  ) u_order (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (clear_i),
      .in_valid_i (issue),
      .in_ready_o (order_ready),
      .in_data_i  (grant_idx),
      .out_valid_o(order_valid),
      .out_ready_i(rd_rsp_valid_i & rd_rsp_last_i & ~clear_i),
      .out_data_o (order_row),
      .count_o    (order_count)
  );

  // every beat has its place reserved, so responses are always taken once out of reset
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rd_rsp_ready_o <= 1'b0;
    end else begin
      rd_rsp_ready_o <= 1'b1;
    end
  end

  for (genvar w = 0; w < Rows; w++) begin : g_beat
    assign beat_valid_o[w] = rd_rsp_valid_i & order_valid & (order_row == RowW'(w)) & ~clear_i;
  end

  always_comb begin
    busy_o = rd_req_valid_o | order_valid;
    for (int w = 0; w < Rows; w++) begin
      busy_o |= (walk_q[w] != WalkIdle) | (reserved_q[w] != '0);
    end
  end

`ifndef SYNTHESIS
  rd_req_hold_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni || clear_i)
      rd_req_valid_o && !rd_req_ready_i |=> rd_req_valid_o && $stable(
      rd_req_o
  ));
  rsp_expected_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni || clear_i)
      rd_rsp_valid_i |-> order_valid);
  burst_in_granule_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni || clear_i)
      rd_req_valid_o |-> 32'(rd_req_o.addr[7:6]) + 32'(rd_req_o.len) < 4);
  for (genvar w = 0; w < Rows; w++) begin : g_row_sva
    // every beat has a place reserved before its request leaves
    beat_has_room_a :
    assert property (@(posedge clk_i) disable iff (!rst_ni || clear_i)
        rd_rsp_valid_i && order_row == RowW'(w) |-> fifo_ready_i[w]);
    reserved_covers_fifo_a :
    assert property (@(posedge clk_i) disable iff (!rst_ni || clear_i)
        fifo_count_i[w] <= reserved_q[w]);
  end
`endif

endmodule
