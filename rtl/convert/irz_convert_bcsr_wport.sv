module irz_convert_bcsr_wport (
    input  logic                        clk_i,
    input  logic                        rst_ni,
    input  logic                        clear_i,
    input  logic                        halt_i,
    // row pointer and index beats addressed to this port
    input  logic                  [1:0] src_valid_i,
    input  irz_pkg::irz_wr_beat_t       src_beat_i   [2],
    output logic                  [1:0] src_take_o,
    // value queues of this port, low and high beat of a 128-byte pair
    input  logic                  [1:0] value_push_i,
    input  irz_pkg::irz_wr_beat_t       value_beat_i [2],
    output logic                  [1:0] value_ready_o,
    output logic                  [1:0] value_empty_o,
    output logic                        idle_o,
    output logic                        wr_valid_o,
    input  logic                        wr_ready_i,
    output irz_pkg::irz_wr_beat_t       wr_o
);

  import irz_pkg::*;

  localparam int unsigned Sources = 4;
  localparam int unsigned SrcRowptr = 0;
  localparam int unsigned SrcColidx = 1;
  localparam int unsigned SrcValueLow = 2;
  localparam int unsigned SrcValueHigh = 3;
  localparam int unsigned ValueQueues = 2;
  localparam int unsigned QueueDepth = 4;
  localparam int unsigned OutDepth = 2;

  logic         [         ValueQueues-1:0] value_valid;
  logic         [         ValueQueues-1:0] value_pop;
  irz_wr_beat_t                            value_beat  [ValueQueues];
  logic         [$clog2(QueueDepth+1)-1:0] value_count [ValueQueues];
  logic         [             Sources-1:0] req;
  logic         [             Sources-1:0] grant;
  /* verilator lint_off UNUSEDSIGNAL */
  logic         [     $clog2(Sources)-1:0] grant_idx;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                                    push;
  irz_wr_beat_t                            beat;
  logic                                    out_ready;
  logic         [  $clog2(OutDepth+1)-1:0] out_count;

  // two value queues per port, so a stalled port does not hold the other
  for (genvar q = 0; q < ValueQueues; q++) begin : gen_queue
    irz_fifo #(
        .T    (irz_wr_beat_t),
        .Depth(QueueDepth)
    ) u_queue (
        .clk_i      (clk_i),
        .rst_ni     (rst_ni),
        .flush_i    (clear_i),
        .in_valid_i (value_push_i[q]),
        .in_ready_o (value_ready_o[q]),
        .in_data_i  (value_beat_i[q]),
        .out_valid_o(value_valid[q]),
        .out_ready_i(value_pop[q]),
        .out_data_o (value_beat[q]),
        .count_o    (value_count[q])
    );
    assign value_empty_o[q] = (value_count[q] == '0);
  end

  // port arbiter
  assign req[SrcRowptr] = src_valid_i[0];
  assign req[SrcColidx] = src_valid_i[1];
  assign req[SrcValueLow] = value_valid[0];
  assign req[SrcValueHigh] = value_valid[1];
  assign push = out_ready && !halt_i && (req != '0);

  irz_rr_arb #(
      .N(Sources)
  ) u_arb (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .req_i      (req),
      .grant_o    (grant),
      .grant_idx_o(grant_idx),
      .advance_i  (push)
  );

  always_comb begin
    beat = value_beat[0];
    if (grant[SrcRowptr]) begin
      beat = src_beat_i[0];
    end else if (grant[SrcColidx]) begin
      beat = src_beat_i[1];
    end else if (grant[SrcValueHigh]) begin
      beat = value_beat[1];
    end
  end

  assign value_pop[0]  = push && grant[SrcValueLow];
  assign value_pop[1]  = push && grant[SrcValueHigh];
  assign src_take_o[0] = push && grant[SrcRowptr];
  assign src_take_o[1] = push && grant[SrcColidx];

  irz_fifo #(
      .T    (irz_wr_beat_t),
      .Depth(OutDepth)
  ) u_out (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (clear_i),
      .in_valid_i (push),
      .in_ready_o (out_ready),
      .in_data_i  (beat),
      .out_valid_o(wr_valid_o),
      .out_ready_i(wr_ready_i),
      .out_data_o (wr_o),
      .count_o    (out_count)
  );

  assign idle_o = (out_count == '0) && (req == '0);

`ifndef SYNTHESIS
  grant_one_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(
      grant
  ) && ((grant & ~req) == '0));
  wr_hold_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni || clear_i)
      wr_valid_o && !wr_ready_i |=> wr_valid_o && $stable(
      wr_o
  ));
`endif

endmodule
