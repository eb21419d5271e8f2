module irz_convert_bcsr_rdch #(
    parameter int unsigned Sources = 4,
    parameter int unsigned OrderDepth = 32,
    localparam int unsigned SourceW = $clog2(Sources)
) (
    input  logic                               clk_i,
    input  logic                               rst_ni,
    input  logic                               clear_i,
    input  logic                               halt_i,
    input  logic                 [Sources-1:0] req_valid_i,
    input  irz_pkg::irz_rd_req_t               req_i         [Sources],
    output logic                 [Sources-1:0] req_grant_o,
    output logic                               rd_req_valid_o,
    input  logic                               rd_req_ready_i,
    output irz_pkg::irz_rd_req_t               rd_req_o,
    input  logic                               rd_rsp_valid_i,
    output logic                               rd_rsp_ready_o,
    input  irz_pkg::irz_rd_rsp_t               rd_rsp_i,
    output logic                 [Sources-1:0] beat_valid_o,
    output irz_pkg::axi_data_t                 beat_o,
    output logic                               rsp_err_o,
    output logic                               busy_o
);

  import irz_pkg::*;

  logic                                   out_valid_q;
  irz_rd_req_t                            out_q;
  logic                                   out_free;
  logic                                   issue;
  logic        [             Sources-1:0] grant;
  logic        [             SourceW-1:0] grant_idx;
  logic                                   order_ready;
  logic                                   order_valid;
  logic        [             SourceW-1:0] order_head;
  logic        [$clog2(OrderDepth+1)-1:0] order_count;

  // the granted walker takes its credits in the same cycle
  assign out_free = !out_valid_q || rd_req_ready_i;
  assign issue = out_free && order_ready && !halt_i && !clear_i && (req_valid_i != '0);
  assign req_grant_o = issue ? grant : '0;

  irz_rr_arb #(
      .N(Sources)
  ) u_arb (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .req_i      (req_valid_i),
      .grant_o    (grant),
      .grant_idx_o(grant_idx),
      .advance_i  (issue)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      out_valid_q <= 1'b0;
    end else if (clear_i) begin
      out_valid_q <= 1'b0;
    end else if (issue) begin
      out_valid_q <= 1'b1;
    end else if (rd_req_ready_i) begin
      out_valid_q <= 1'b0;
    end
  end

  always_ff @(posedge clk_i) begin
    if (issue) begin
      out_q <= req_i[grant_idx];
    end
  end

  assign rd_req_valid_o = out_valid_q;
  assign rd_req_o = out_q;

  // responses come back in request order, so the order queue names each burst's owner
  irz_fifo #(
      .T    (logic [SourceW-1:0]),
      .Depth(OrderDepth)
  ) u_order (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (clear_i),
      .in_valid_i (issue),
      .in_ready_o (order_ready),
      .in_data_i  (grant_idx),
      .out_valid_o(order_valid),
      .out_ready_i(rd_rsp_valid_i && rd_rsp_i.last && !clear_i),
      .out_data_o (order_head),
      .count_o    (order_count)
  );

  // every beat already has room in its buffer, and beats seen during a kill are dropped
  assign rd_rsp_ready_o = 1'b1;
  always_comb begin
    beat_valid_o = '0;
    if (rd_rsp_valid_i && !clear_i) begin
      beat_valid_o[order_head] = 1'b1;
    end
  end
  assign beat_o = rd_rsp_i.data;
  assign rsp_err_o = rd_rsp_valid_i && rd_rsp_i.err && !clear_i;
  assign busy_o = out_valid_q || (order_count != '0);

`ifndef SYNTHESIS
  req_hold_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni || clear_i)
      rd_req_valid_o && !rd_req_ready_i |=> rd_req_valid_o && $stable(
      rd_req_o
  ));
  rsp_has_owner_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni || clear_i)
      rd_rsp_valid_i |-> order_valid);
  grant_onehot_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(req_grant_o));
`endif

endmodule
