module irz_spmm_gather_issue #(
    parameter int unsigned RowDepth = 4
) (
    input  logic                                      clk_i,
    input  logic                                      rst_ni,
    input  logic                                      clear_i,
    input  logic                                      kill_i,
    input  logic                                      halt_i,
    input  logic                                      row_valid_i,
    output logic                                      row_ready_o,
    input  irz_spmm_gather_pkg::irz_spmm_gather_row_t row_i,
    output logic                                      rd_req_valid_o,
    input  logic                                      rd_req_ready_i,
    output irz_pkg::irz_rd_req_t                      rd_req_o,
    output logic                                      busy_o
);

  import irz_pkg::*;
  import irz_spmm_gather_pkg::*;

  typedef logic [RowBeatsW-1:0] beats_t;

  irz_spmm_gather_row_t                          head;
  logic                                          head_valid;
  logic                                          take;
  logic                 [$clog2(RowDepth+1)-1:0] row_count;
  logic                                          cur_valid_q;
  logic                 [         BeatAddrW-1:0] cur_beat_q;
  beats_t                                        cur_left_q;
  logic                                          held_q;
  logic                 [                   2:0] granule_beats;
  logic                 [                   2:0] burst_beats;
  logic                                          issue;
  logic                                          row_done;

  irz_fifo #(
      .T    (irz_spmm_gather_row_t),
      .Depth(RowDepth)
  ) u_rows (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (clear_i),
      .in_valid_i (row_valid_i),
      .in_ready_o (row_ready_o),
      .in_data_i  (row_i),
      .out_valid_o(head_valid),
      .out_ready_i(take),
      .out_data_o (head),
      .count_o    (row_count)
  );

  // bursts up to the end of each 256-byte granule
  assign granule_beats = 3'd4 - 3'(cur_beat_q[1:0]);
  assign burst_beats = (cur_left_q < beats_t'(granule_beats)) ? 3'(cur_left_q) : granule_beats;

  // after a read error no new burst starts, but one already presented is held until taken
  assign rd_req_valid_o = cur_valid_q && !kill_i && (!halt_i || held_q);
  assign rd_req_o = '{addr: {cur_beat_q, 6'd0}, len: 2'(burst_beats - 3'd1)};
  assign issue = rd_req_valid_o && rd_req_ready_i;
  assign row_done = issue && (cur_left_q == beats_t'(burst_beats));
  assign take = head_valid && !halt_i && (!cur_valid_q || row_done);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cur_valid_q <= 1'b0;
      cur_beat_q <= '0;
      cur_left_q <= '0;
      held_q <= 1'b0;
    end else if (clear_i) begin
      cur_valid_q <= 1'b0;
      held_q <= 1'b0;
    end else begin
      held_q <= rd_req_valid_o && !rd_req_ready_i;
      if (take) begin
        cur_valid_q <= 1'b1;
        cur_beat_q  <= head.beat;
        cur_left_q  <= head.beats;
      end else if (row_done) begin
        cur_valid_q <= 1'b0;
      end else if (issue) begin
        cur_beat_q <= cur_beat_q + BeatAddrW'(burst_beats);
        cur_left_q <= cur_left_q - beats_t'(burst_beats);
      end
    end
  end

  assign busy_o = cur_valid_q || (row_count != '0);

`ifndef SYNTHESIS
  property p_req_hold;
    @(posedge clk_i) disable iff (!rst_ni || kill_i || clear_i)
    rd_req_valid_o && !rd_req_ready_i |=> rd_req_valid_o && $stable(
        rd_req_o
    );
  endproperty
  assert property (p_req_hold);

  property p_burst_in_granule;
    @(posedge clk_i) disable iff (!rst_ni)
    rd_req_valid_o |-> 3'(rd_req_o.addr[7:6]) + 3'(rd_req_o.len) < 3'd4;
  endproperty
  assert property (p_burst_in_granule);

  property p_row_not_empty;
    @(posedge clk_i) disable iff (!rst_ni || clear_i) row_valid_i |-> row_i.beats != '0;
  endproperty
  assert property (p_row_not_empty);

  property p_cur_not_empty;
    @(posedge clk_i) disable iff (!rst_ni) cur_valid_q |-> cur_left_q != '0;
  endproperty
  assert property (p_cur_not_empty);
`endif

endmodule
