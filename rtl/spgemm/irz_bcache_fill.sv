module irz_bcache_fill #(
    parameter  irz_pkg::irz_cfg_t Cfg   = irz_pkg::IrzDefaultCfg,
    localparam int unsigned       SlotW = $clog2(Cfg.BcacheLines)
) (
    input  logic                                                 clk_i,
    input  logic                                                 rst_ni,
    input  logic                                                 clear_i,
    input  logic                                                 kill_i,
    // fill requests from the tag check
    input  logic                 [                          3:0] req_valid_i,
    output logic                 [                          3:0] req_ready_o,
    input  logic                 [                    SlotW-1:0] req_slot_i,
    input  logic                 [irz_bcache_pkg::LineAddrW-1:0] req_line_i,
    input  logic                 [                          1:0] req_first_beat_i,
    input  logic                 [                          1:0] req_last_beat_i,
    // RdBcache0 to RdBcache3
    output logic                 [                          3:0] rd_req_valid_o,
    input  logic                 [                          3:0] rd_req_ready_i,
    output irz_pkg::irz_rd_req_t                                 rd_req_o        [4],
    input  logic                 [                          3:0] rd_rsp_valid_i,
    output logic                 [                          3:0] rd_rsp_ready_o,
    input  irz_pkg::irz_rd_rsp_t                                 rd_rsp_i        [4],
    // beat writes into the data banks
    output logic                 [                          3:0] wr_valid_o,
    input  logic                 [                          3:0] wr_grant_i,
    output logic                 [                    SlotW-1:0] wr_slot_o       [4],
    output logic                 [                          1:0] wr_beat_o       [4],
    output logic                 [        irz_pkg::AxiDataW-1:0] wr_data_o       [4],
    // line complete
    output logic                 [                          3:0] done_valid_o,
    output logic                 [                    SlotW-1:0] done_slot_o     [4],
    output logic                                                 busy_o
);

  import irz_pkg::*;
  import irz_bcache_pkg::*;

  // the order queue holds at least the channel's id quota, so the read engine sets the limit
  localparam int unsigned TrackDepth = rd_quota(Cfg, int'(RdBcache0)) + 2;

  typedef struct packed {
    logic [SlotW-1:0]     slot;
    logic [LineAddrW-1:0] line;
    logic [1:0]           first_beat;
    logic [1:0]           last_beat;
  } fill_req_t;

  typedef struct packed {
    logic [SlotW-1:0] slot;
    logic [1:0]       first_beat;
    logic [1:0]       last_beat;
  } track_t;

  logic [3:0] busy;

  for (genvar c = 0; c < NumChannels; c++) begin : gen_channel
    fill_req_t                            req_head;
    logic                                 req_head_valid;
    logic                                 issue;
    track_t                               track_head;
    logic                                 track_valid;
    logic                                 track_in_ready;
    logic                                 take;
    logic      [                     1:0] beat_q;
    logic      [                     1:0] req_count;
    logic      [$clog2(TrackDepth+1)-1:0] track_count;

    irz_fifo #(
        .T    (fill_req_t),
        .Depth(2)
    ) u_req (
        .clk_i(clk_i),
        .rst_ni(rst_ni),
        .flush_i(clear_i),
        .in_valid_i(req_valid_i[c]),
        .in_ready_o(req_ready_o[c]),
        .in_data_i(
        '{
            slot: req_slot_i,
            line: req_line_i,
            first_beat: req_first_beat_i,
            last_beat: req_last_beat_i
        }
        ),
        .out_valid_o(req_head_valid),
        .out_ready_i(issue),
        .out_data_o(req_head),
        .count_o(req_count)
    );

    assign rd_req_valid_o[c] = req_head_valid && track_in_ready && !kill_i;
    assign rd_req_o[c] = '{
            addr: {req_head.line, req_head.first_beat, 6'b0},
            len: req_head.last_beat - req_head.first_beat
        };
    assign issue = rd_req_valid_o[c] && rd_req_ready_i[c];

    irz_fifo #(
        .T    (track_t),
        .Depth(TrackDepth)
    ) u_track (
        .clk_i(clk_i),
        .rst_ni(rst_ni),
        .flush_i(clear_i),
        .in_valid_i(issue),
        .in_ready_o(track_in_ready),
        .in_data_i(
        '{slot: req_head.slot, first_beat: req_head.first_beat, last_beat: req_head.last_beat}
        ),
        .out_valid_o(track_valid),
        .out_ready_i(take && rd_rsp_i[c].last),
        .out_data_o(track_head),
        .count_o(track_count)
    );

    // beats of a burst, in address order
    assign wr_valid_o[c] = rd_rsp_valid_i[c] && track_valid && !kill_i;
    assign wr_slot_o[c] = track_head.slot;
    assign wr_beat_o[c] = track_head.first_beat + beat_q;
    assign wr_data_o[c] = rd_rsp_i[c].data;
    assign take = wr_valid_o[c] && wr_grant_i[c];

    // data returned during a kill is dropped
    assign rd_rsp_ready_o[c] = take || kill_i;

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        beat_q <= '0;
      end else if (clear_i) begin
        beat_q <= '0;
      end else if (take) begin
        beat_q <= rd_rsp_i[c].last ? 2'd0 : beat_q + 2'd1;
      end
    end

    assign done_valid_o[c] = take && rd_rsp_i[c].last;
    assign done_slot_o[c] = track_head.slot;
    assign busy[c] = (req_count != '0) || (track_count != '0);

`ifndef SYNTHESIS
    property p_rsp_expected;
      @(posedge clk_i) disable iff (!rst_ni || kill_i) rd_rsp_valid_i[c] |-> track_valid;
    endproperty
    assert property (p_rsp_expected);

    property p_burst_length;
      @(posedge clk_i) disable iff (!rst_ni || clear_i)
      take |-> rd_rsp_i[c].last == (wr_beat_o[c] == track_head.last_beat);
    endproperty
    assert property (p_burst_length);

    // a request not taken stays, unless a kill drops it
    logic      held_q;
    fill_req_t held_req_q;

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        held_q <= 1'b0;
      end else begin
        held_q <= rd_req_valid_o[c] && !rd_req_ready_i[c];
      end
    end

    always_ff @(posedge clk_i) begin
      held_req_q <= req_head;
    end

    property p_req_hold;
      @(posedge clk_i) disable iff (!rst_ni || kill_i)
      held_q |-> rd_req_valid_o[c] && (req_head == held_req_q);
    endproperty
    assert property (p_req_hold);

    property p_request_in_granule;
      @(posedge clk_i) disable iff (!rst_ni)
      rd_req_valid_o[c] |-> req_head.first_beat <= req_head.last_beat;
    endproperty
    assert property (p_request_in_granule);
`endif
  end

  assign busy_o = |busy;

endmodule
