module irz_gemm_scan_bfetch (
    input  logic                     clk_i,
    input  logic                     rst_ni,
    input  logic                     start_i,
    /* verilator lint_off UNUSEDSIGNAL */
    input  irz_pkg::irz_cmd_t        cmd_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                     kill_i,
    output logic                     busy_o,
    output logic                     err_valid_o,
    output irz_pkg::irz_err_t        err_o,
    input  logic                     miss_valid_i,
    output logic                     miss_ready_o,
    input  irz_gemm_scan_pkg::col_t  miss_k_i,
    output logic                     rd_req_valid_o,
    input  logic                     rd_req_ready_i,
    output irz_pkg::irz_rd_req_t     rd_req_o,
    input  logic                     rd_rsp_valid_i,
    output logic                     rd_rsp_ready_o,
    input  irz_pkg::irz_rd_rsp_t     rd_rsp_i,
    output logic                     fill_valid_o,
    input  logic                     fill_ready_i,
    output irz_gemm_scan_pkg::brow_t fill_o
);

  import irz_pkg::*;
  import irz_gemm_scan_pkg::*;

  localparam int unsigned OrderDepth = 64;

  typedef enum logic {
    KindRowptr = 1'b0,
    KindColidx = 1'b1
  } kind_e;

  logic                                  flush;
  col_t                                  kb_last_q;
  col_t                                  nb_last_q;
  logic                                  halted_q;
  logic                                  err_valid_q;
  irz_err_t                              err_q;

  // row pointer side
  logic                                  r_req_valid;
  beat_addr_t                            r_req_beat;
  logic                                  r_req_fire;
  logic                                  rh_beat;
  logic                                  r_rsp_fire;
  logic                                  crec_push;
  crec_t                                 crec_in;
  logic                                  crec_pop;
  logic                                  bad_rowptr;
  axi_addr_t                             bad_rowptr_addr;
  logic                                  r_busy;

  // index side
  logic                                  c_req_valid;
  beat_addr_t                            c_req_beat;
  logic                                  c_req_fire;
  logic                                  ctag_push;
  logic                                  ctag_ready;
  ctag_t                                 ctag_in;
  logic                                  ch_beat;
  logic                                  c_rsp_fire;
  logic                                  c_busy;
  logic                                  f_busy;

  // request order
  logic                                  order_ready;
  logic                                  order_valid;
  kind_e                                 order_head;
  logic                                  req_fire;
  kind_e                                 req_kind;
  logic                                  lock_q;
  kind_e                                 lock_kind_q;
  logic                                  rsp_fire;
  /* verilator lint_off UNUSEDSIGNAL */
  logic       [$clog2(OrderDepth+1)-1:0] order_count;
  /* verilator lint_on UNUSEDSIGNAL */

  assign flush = kill_i || start_i;

  // last block row and column of B
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      kb_last_q <= '0;
      nb_last_q <= '0;
    end else if (start_i) begin
      kb_last_q <= cmd_i.kb - 1'b1;
      nb_last_q <= cmd_i.nb - 1'b1;
    end
  end

  irz_gemm_scan_bfetch_rowptr u_rowptr (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .flush_i     (flush),
      .halted_i    (halted_q),
      .b_rowptr_i  (cmd_i.desc.b_rowptr),
      .b_nnz_i     (cmd_i.desc.b_nnz),
      .kb_last_i   (kb_last_q),
      .miss_valid_i(miss_valid_i),
      .miss_ready_o(miss_ready_o),
      .miss_k_i    (miss_k_i),
      .req_valid_o (r_req_valid),
      .req_beat_o  (r_req_beat),
      .req_fire_i  (r_req_fire),
      .rsp_ready_o (rh_beat),
      .rsp_fire_i  (r_rsp_fire),
      .rsp_data_i  (rd_rsp_i.data),
      .crec_valid_o(crec_push),
      .crec_o      (crec_in),
      .crec_pop_i  (crec_pop),
      .bad_o       (bad_rowptr),
      .bad_addr_o  (bad_rowptr_addr),
      .busy_o      (r_busy)
  );

  irz_gemm_scan_bfetch_colidx u_colidx (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .flush_i     (flush),
      .halted_i    (halted_q),
      .b_colidx_i  (cmd_i.desc.b_colidx),
      .crec_valid_i(crec_push),
      .crec_i      (crec_in),
      .crec_pop_o  (crec_pop),
      .req_valid_o (c_req_valid),
      .req_beat_o  (c_req_beat),
      .req_fire_i  (c_req_fire),
      .ctag_valid_o(ctag_push),
      .ctag_ready_i(ctag_ready),
      .ctag_o      (ctag_in),
      .busy_o      (c_busy)
  );

  irz_gemm_scan_bfetch_fill u_fill (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .flush_i     (flush),
      .halted_i    (halted_q),
      .nb_last_i   (nb_last_q),
      .ctag_valid_i(ctag_push),
      .ctag_ready_o(ctag_ready),
      .ctag_i      (ctag_in),
      .rsp_ready_o (ch_beat),
      .rsp_fire_i  (c_rsp_fire),
      .rsp_data_i  (rd_rsp_i.data),
      .fill_valid_o(fill_valid_o),
      .fill_ready_i(fill_ready_i),
      .fill_o      (fill_o),
      .busy_o      (f_busy)
  );

  // one beat per request, index reads first unless a row pointer read is already offered
  assign req_kind = lock_q ? lock_kind_q : (c_req_valid ? KindColidx : KindRowptr);
  assign rd_req_valid_o = (c_req_valid || r_req_valid) && order_ready;
  assign rd_req_o = '{
          addr: {((req_kind == KindColidx) ? c_req_beat : r_req_beat), 6'd0},
          len: 2'd0
      };
  assign req_fire = rd_req_valid_o && rd_req_ready_i;
  assign r_req_fire = req_fire && (req_kind == KindRowptr);
  assign c_req_fire = req_fire && (req_kind == KindColidx);

  irz_fifo #(
      .T    (kind_e),
      .Depth(OrderDepth)
  ) u_order (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (flush),
      .in_valid_i (req_fire),
      .in_ready_o (order_ready),
      .in_data_i  (req_kind),
      .out_valid_o(order_valid),
      .out_ready_i(rsp_fire),
      .out_data_o (order_head),
      .count_o    (order_count)
  );

  // response routing
  assign rd_rsp_ready_o = kill_i || halted_q ||
      (order_valid && ((order_head == KindRowptr) ? rh_beat : ch_beat));
  assign rsp_fire = rd_rsp_valid_i && rd_rsp_ready_o && !kill_i && !halted_q;
  assign r_rsp_fire = rsp_fire && (order_head == KindRowptr);
  assign c_rsp_fire = rsp_fire && (order_head == KindColidx);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      halted_q <= 1'b0;
      err_valid_q <= 1'b0;
      err_q <= '{code: StatusOk, addr: '0};
      lock_q <= 1'b0;
      lock_kind_q <= KindRowptr;
    end else if (flush) begin
      halted_q <= 1'b0;
      err_valid_q <= 1'b0;
      lock_q <= 1'b0;
    end else begin
      err_valid_q <= 1'b0;
      lock_q <= rd_req_valid_o && !rd_req_ready_i;
      lock_kind_q <= req_kind;

      // stop on a read error, which the read engine reports
      if (rd_rsp_valid_i && rd_rsp_ready_o && !kill_i && rd_rsp_i.err) begin
        halted_q <= 1'b1;
      end

      if (bad_rowptr && !halted_q) begin
        halted_q <= 1'b1;
        err_valid_q <= 1'b1;
        err_q <= '{code: StatusBadRowptr, addr: bad_rowptr_addr};
      end
    end
  end

  assign err_valid_o = err_valid_q;
  assign err_o = err_q;
  assign busy_o = r_busy || c_busy || order_valid || f_busy || err_valid_q;

`ifndef SYNTHESIS
  property p_req_hold;
    @(posedge clk_i) disable iff (!rst_ni || kill_i)
    rd_req_valid_o && !rd_req_ready_i |=> rd_req_valid_o && $stable(
        rd_req_o
    );
  endproperty
  assert property (p_req_hold);

  property p_rsp_expected;
    @(posedge clk_i) disable iff (!rst_ni || kill_i) rd_rsp_valid_i |-> order_valid;
  endproperty
  assert property (p_rsp_expected);

  property p_single_beat;
    @(posedge clk_i) disable iff (!rst_ni || kill_i) rsp_fire |-> rd_rsp_i.last;
  endproperty
  assert property (p_single_beat);
`endif

endmodule
