module irz_spmv_scale #(
    parameter int unsigned TagW = irz_pkg::BlkDimW
) (
    input  logic                                             clk_i,
    input  logic                                             rst_ni,
    input  logic                                             clear_i,
    /* verilator lint_off UNUSEDSIGNAL */
    input  irz_pkg::irz_cmd_t                                cmd_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                                             fp64_i,
    input  logic                                             beta_zero_i,
    output logic                                             busy_o,
    input  logic                                             in_valid_i,
    output logic                                             in_ready_o,
    input  irz_pkg::irz_spmv_rowvec_t                        in_i,
    // RdYOld
    output logic                                             rd_req_valid_o,
    input  logic                                             rd_req_ready_i,
    output irz_pkg::irz_rd_req_t                             rd_req_o,
    input  logic                                             rd_rsp_valid_i,
    output logic                                             rd_rsp_ready_o,
    /* verilator lint_off UNUSEDSIGNAL */
    input  irz_pkg::irz_rd_rsp_t                             rd_rsp_i,
    /* verilator lint_on UNUSEDSIGNAL */
    // shared scaling lanes, lane group 0
    output logic                                             lane_valid_o,
    output logic                      [                 3:0] lane_go_o,
    output logic                      [irz_pkg::RawVecW-1:0] lane_sum_o,
    output logic                      [irz_pkg::RawVecW-1:0] lane_old_o,
    output logic                      [            TagW-1:0] lane_tag_o,
    input  logic                                             res_valid_i,
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic                      [            TagW-1:0] res_tag_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                      [irz_pkg::RawVecW-1:0] res_i,
    // scaled block rows
    output logic                                             out_valid_o,
    input  logic                                             out_ready_i,
    output irz_pkg::irz_spmv_rowvec_t                        out_o
);

  import irz_pkg::*;

  localparam int unsigned OutDepth = 16;
  localparam int unsigned PendDepth = 16;
  localparam int unsigned OccW = $clog2(OutDepth + 1);
  localparam int unsigned Lanes = 4;

  if (TagW < BlkDimW) begin : gen_tag_check
    $error("irz_spmv_scale: the lane tag cannot hold a block row");
  end

  logic                                       pend_in_ready;
  logic                                       pend_valid;
  irz_spmv_rowvec_t                           pend_head;
  /* verilator lint_off UNUSEDSIGNAL */
  logic             [$clog2(PendDepth+1)-1:0] pend_count;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                                       req_valid_q;
  irz_rd_req_t                                req_q;
  logic             [               OccW-1:0] occupancy_q;
  logic                                       credit;
  logic                                       pipe_valid;
  irz_spmv_rowvec_t                           pipe_row;
  axi_data_t                                  pipe_old_beat;

  logic                                       out_in_ready;
  /* verilator lint_off UNUSEDSIGNAL */
  logic             [               OccW-1:0] out_count;
  /* verilator lint_on UNUSEDSIGNAL */

  // old y reads, one beat per block row, in row order of arrival
  assign credit = (occupancy_q < OccW'(OutDepth));
  assign in_ready_o = !clear_i &&
      (beta_zero_i ? credit : (pend_in_ready && (!req_valid_q || rd_req_ready_i)));

  irz_fifo_ram #(
      .T    (irz_spmv_rowvec_t),
      .Depth(PendDepth)
  ) u_pending (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (clear_i),
      .in_valid_i (in_valid_i && in_ready_o && !beta_zero_i),
      .in_ready_o (pend_in_ready),
      .in_data_i  (in_i),
      .out_valid_o(pend_valid),
      .out_ready_i(pipe_valid && !beta_zero_i),
      .out_data_o (pend_head),
      .count_o    (pend_count)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      req_valid_q <= 1'b0;
      req_q <= '0;
    end else if (clear_i) begin
      req_valid_q <= 1'b0;
    end else if (in_valid_i && in_ready_o && !beta_zero_i) begin
      /* verilator lint_off UNUSEDSIGNAL */
      axi_addr_t y_addr;
      /* verilator lint_on UNUSEDSIGNAL */
      y_addr = desc_out(cmd_i.desc) + (AxiAddrW'(in_i.row) << (3'd4 + 3'(fp64_i)));
      req_valid_q <= 1'b1;
      req_q <= '{addr: {y_addr[AxiAddrW-1:6], 6'd0}, len: 2'd0};
    end else if (rd_req_ready_i) begin
      req_valid_q <= 1'b0;
    end
  end

  assign rd_req_valid_o = req_valid_q;
  assign rd_req_o = req_q;
  assign rd_rsp_ready_o = clear_i || (pend_valid && credit);

  // rows enter the lanes
  assign pipe_valid = !clear_i && credit && (beta_zero_i ? in_valid_i : (pend_valid && rd_rsp_valid_i));
  assign pipe_row = beta_zero_i ? in_i : pend_head;
  assign pipe_old_beat = rd_rsp_i.data;

  always_comb begin
    logic [5:0] offset;
    offset = 6'(pipe_row.row << (3'd4 + 3'(fp64_i)));
    lane_old_o = RawVecW'(pipe_old_beat >> {offset, 3'd0});
    for (int i = 0; i < Lanes; i++) begin
      lane_go_o[i] = pipe_valid && ({pipe_row.row, 2'(i)} < (BlkDimW + 2)'(cmd_i.desc.m));
    end
  end

  assign lane_valid_o = pipe_valid;
  assign lane_sum_o   = pipe_row.vec;
  assign lane_tag_o   = TagW'(pipe_row.row);

  irz_fifo_ram #(
      .T    (irz_spmv_rowvec_t),
      .Depth(OutDepth)
  ) u_out (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (clear_i),
      .in_valid_i (res_valid_i),
      .in_ready_o (out_in_ready),
      .in_data_i  ('{row: res_tag_i[BlkDimW-1:0], vec: res_i}),
      .out_valid_o(out_valid_o),
      .out_ready_i(out_ready_i),
      .out_data_o (out_o),
      .count_o    (out_count)
  );

  // rows in the lanes or the output queue
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      occupancy_q <= '0;
    end else if (clear_i) begin
      occupancy_q <= '0;
    end else begin
      occupancy_q <= occupancy_q + OccW'(pipe_valid) - OccW'(out_valid_o && out_ready_i);
    end
  end

  assign busy_o = (occupancy_q != '0) || pend_valid || req_valid_q;

`ifndef SYNTHESIS
  property p_out_room;
    @(posedge clk_i) disable iff (!rst_ni || clear_i) res_valid_i |-> out_in_ready;
  endproperty
  assert property (p_out_room);

  property p_req_hold;
    @(posedge clk_i) disable iff (!rst_ni || clear_i)
    rd_req_valid_o && !rd_req_ready_i |=> rd_req_valid_o && $stable(
        rd_req_o
    );
  endproperty
  assert property (p_req_hold);

  property p_rsp_expected;
    @(posedge clk_i) disable iff (!rst_ni || clear_i) rd_rsp_valid_i |-> pend_valid;
  endproperty
  assert property (p_rsp_expected);

  property p_result_expected;
    @(posedge clk_i) disable iff (!rst_ni || clear_i) res_valid_i |-> occupancy_q != '0;
  endproperty
  assert property (p_result_expected);
`endif

endmodule
