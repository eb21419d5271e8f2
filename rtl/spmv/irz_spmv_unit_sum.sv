module irz_spmv_unit_sum #(
    parameter irz_pkg::irz_cfg_t Cfg = irz_pkg::IrzDefaultCfg,
    localparam int unsigned NumCtx = Cfg.SpmvCtxPerUnit,
    localparam int unsigned CtxW = $clog2(NumCtx)
) (
    input  logic                                             clk_i,
    input  logic                                             rst_ni,
    input  logic                                             clear_i,
    input  logic                                             fp64_i,
    output logic                                             busy_o,
    // products taken by the block unit
    input  logic                                             sent_valid_i,
    input  logic                      [            CtxW-1:0] sent_ctx_i,
    input  logic                                             sent_first_i,
    output logic                      [irz_pkg::RawVecW-1:0] sum_o,
    // returned sums
    input  logic                                             res_valid_i,
    input  irz_pkg::irz_spmv_sum_t                           res_i,
    input  logic                                             finish_valid_i,
    input  logic                      [irz_pkg::BlkDimW-1:0] finish_row_i,
    // finished rows
    output logic                                             done_valid_o,
    input  logic                                             done_ready_i,
    output irz_pkg::irz_spmv_rowvec_t                        done_o,
    output logic                                             release_valid_o,
    output logic                      [            CtxW-1:0] release_ctx_o
);

  import irz_pkg::*;

  localparam int unsigned MaxSumDelay = Fp64MulStages;

  logic             [     MaxSumDelay-1:0] sd_valid_q;
  logic             [            CtxW-1:0] sd_ctx_q      [MaxSumDelay];
  logic             [     MaxSumDelay-1:0] sd_first_q;
  logic                                    sum_read;
  logic             [            CtxW-1:0] sum_read_ctx;
  logic                                    sum_first_q;
  logic             [         RawVecW-1:0] sum_rdata;
  logic             [            CtxW-1:0] res_ctx;
  logic                                    done_in_ready;
  logic                                    done_valid;
  logic             [            CtxW-1:0] done_ctx;
  irz_spmv_rowvec_t                        done_row;
  /* verilator lint_off UNUSEDSIGNAL */
  logic             [$clog2(NumCtx+1)-1:0] done_count;
  /* verilator lint_on UNUSEDSIGNAL */

  // running sum, read so that it is presented SumDelay cycles after the handshake
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sd_valid_q  <= '0;
      sd_first_q  <= '0;
      sum_first_q <= 1'b0;
      for (int s = 0; s < MaxSumDelay; s++) begin
        sd_ctx_q[s] <= '0;
      end
    end else if (clear_i) begin
      sd_valid_q <= '0;
    end else begin
      sd_valid_q  <= {sd_valid_q[MaxSumDelay-2:0], sent_valid_i};
      sd_first_q  <= {sd_first_q[MaxSumDelay-2:0], sent_first_i};
      sd_ctx_q[0] <= sent_ctx_i;
      for (int s = 1; s < MaxSumDelay; s++) begin
        sd_ctx_q[s] <= sd_ctx_q[s-1];
      end
      sum_first_q <= fp64_i ? sd_first_q[Fp64MulStages-2] : sd_first_q[Fp32MulStages-2];
    end
  end

  assign sum_read = fp64_i ? sd_valid_q[Fp64MulStages-2] : sd_valid_q[Fp32MulStages-2];
  assign sum_read_ctx = fp64_i ? sd_ctx_q[Fp64MulStages-2] : sd_ctx_q[Fp32MulStages-2];
  assign res_ctx = CtxW'(res_i.ctx);

  irz_ram_1r1w #(
      .Width(RawVecW),
      .Depth(NumCtx)
  ) u_sums (
      .clk_i  (clk_i),
      .we_i   (res_valid_i && !clear_i),
      .waddr_i(res_ctx),
      .wdata_i(res_i.sum),
      .re_i   (sum_read),
      .raddr_i(sum_read_ctx),
      .rdata_o(sum_rdata)
  );

  assign sum_o = sum_first_q ? '0 : sum_rdata;

  // finished rows wait here until the scaling stage takes them
  irz_fifo_ram #(
      .T    (logic [$bits(irz_spmv_rowvec_t)+CtxW-1:0]),
      .Depth(NumCtx)
  ) u_done (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (clear_i),
      .in_valid_i (finish_valid_i),
      .in_ready_o (done_in_ready),
      .in_data_i  ({finish_row_i, res_i.sum, res_ctx}),
      .out_valid_o(done_valid),
      .out_ready_i(done_ready_i),
      .out_data_o ({done_row, done_ctx}),
      .count_o    (done_count)
  );

  assign done_valid_o = done_valid;
  assign done_o = done_row;
  assign release_valid_o = done_valid && done_ready_i;
  assign release_ctx_o = done_ctx;

  assign busy_o = (|sd_valid_q) || done_valid;

`ifndef SYNTHESIS
  property p_done_room;
    @(posedge clk_i) disable iff (!rst_ni || clear_i) finish_valid_i |-> done_in_ready;
  endproperty
  assert property (p_done_room);

  property p_finish_with_sum;
    @(posedge clk_i) disable iff (!rst_ni || clear_i) finish_valid_i |-> res_valid_i;
  endproperty
  assert property (p_finish_with_sum);
`endif

endmodule
