module irz_gemm_merge #(
    parameter irz_pkg::irz_cfg_t Cfg = irz_pkg::IrzDefaultCfg
) (
    input  logic                                            clk_i,
    input  logic                                            rst_ni,
    input  logic                                            cmd_start_i,
    /* verilator lint_off UNUSEDSIGNAL */
    input  irz_pkg::irz_cmd_t                               cmd_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                                            kill_i,
    output logic                                            idle_o,
    output logic                                            err_valid_o,
    output irz_pkg::irz_err_t                               err_o,
    input  logic                                            plan_valid_i,
    output logic                                            plan_ready_o,
    input  irz_pkg::irz_gemm_plan_t                         plan_i,
    output logic                                            bwalk_rd_req_valid_o,
    input  logic                                            bwalk_rd_req_ready_i,
    output irz_pkg::irz_rd_req_t                            bwalk_rd_req_o,
    input  logic                                            bwalk_rd_rsp_valid_i,
    output logic                                            bwalk_rd_rsp_ready_o,
    input  irz_pkg::irz_rd_rsp_t                            bwalk_rd_rsp_i,
    output logic                                            aload_valid_o,
    input  logic                                            aload_ready_i,
    output irz_pkg::irz_gemm_aload_t                        aload_o,
    output logic                                            feed_valid_o,
    input  logic                                            feed_ready_i,
    output irz_pkg::irz_gemm_feed_t                         feed_o,
    output logic                                            kgrp_valid_o,
    input  logic                                            kgrp_ready_i,
    output irz_pkg::irz_gemm_kgrp_t                         kgrp_o,
    output logic                                            bcol_valid_o,
    input  logic                                            bcol_ready_i,
    output irz_pkg::irz_gemm_bcol_t                         bcol_o,
    output logic                                            pass_valid_o,
    input  logic                                            pass_ready_i,
    output logic                     [irz_pkg::BlkDimW-1:0] pass_base_o
);

  import irz_pkg::*;

  localparam int unsigned Rows = 2 ** BlkRowTagW;
  localparam int unsigned EntryAddrW = $clog2(MergeEntries);
  localparam int unsigned EntryCountW = EntryAddrW + 1;
  localparam int unsigned BufAddrW = EntryAddrW + 1;
  localparam int unsigned ColEndW = BlkDimW + 1;

  logic                                                       flush;
  logic                                                       fp64_q;
  logic                                                       symbolic_q;
  logic           [          31:0]                            k_last_elem;
  logic           [   BlkDimW-1:0]                            k_last_q;
  logic           [           1:0]                            k_tail_q;

  logic                                                       wr_valid;
  logic           [  BufAddrW-1:0]                            wr_addr;
  logic           [   BlkDimW-1:0]                            wr_k;
  logic           [   BlkIdxW-1:0]                            wr_pos;
  logic           [   BlkIdxW-1:0]                            wr_b_first;
  logic           [   BlkIdxW-1:0]                            wr_b_count;
  logic           [           1:0]                            half_full;
  irz_gemm_plan_t                                             start_rec          [2];
  logic           [           1:0][Rows-1:0][EntryCountW-1:0] row_end;
  logic           [           1:0]                            half_release;
  logic                                                       byp_valid;
  logic                                                       byp_ready;
  irz_gemm_plan_t                                             byp;
  logic                                                       load_idle;
  logic                                                       fill_active;
  logic                                                       fill_half;
  logic                                                       fill_seen;
  logic           [BlkRowTagW-1:0]                            fill_row;

  logic                                                       grp_valid;
  logic                                                       grp_ready;
  irz_gemm_plan_t                                             grp;
  logic                                                       grp_first;
  logic                                                       grp_last;
  logic                                                       core_idle;

  logic                                                       range_job_valid;
  logic                                                       range_job_ready;
  logic           [   BlkIdxW-1:0]                            range_job_first;
  logic           [   BlkIdxW-1:0]                            range_job_count;
  logic           [   BlkDimW-1:0]                            range_job_col_base;
  logic           [   ColEndW-1:0]                            range_job_col_end;
  logic                                                       range_valid;
  logic                                                       range_ready;
  logic           [   BlkIdxW-1:0]                            range_first;
  logic           [   BlkIdxW-1:0]                            range_count;
  logic                                                       range_beyond_valid;
  logic           [   BlkDimW-1:0]                            range_beyond;
  logic                                                       col_job_valid;
  logic                                                       col_job_ready;
  logic           [   BlkIdxW-1:0]                            col_job_first;
  logic           [   BlkIdxW-1:0]                            col_job_count;
  logic                                                       out_idle;
  logic                                                       walk_idle;

  assign flush = kill_i || cmd_start_i;

  // command decode and the last k element, taken at the start. The descriptor check rejects k = 0,
  // so k - 1 never wraps.
  assign k_last_elem = cmd_i.desc.k - 32'd1;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fp64_q <= 1'b0;
      symbolic_q <= 1'b0;
      k_last_q <= '0;
      k_tail_q <= '0;
    end else if (cmd_start_i) begin
      fp64_q <= (cmd_i.desc.dtype == TypeFp64);
      symbolic_q <= (cmd_i.desc.opcode == OpSymbolic);
      k_last_q <= k_last_elem[BlkDimW+1:2];
      k_tail_q <= k_last_elem[1:0];
    end
  end

  irz_gemm_merge_load u_load (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .flush_i      (flush),
      .plan_valid_i (plan_valid_i),
      .plan_ready_o (plan_ready_o),
      .plan_i       (plan_i),
      .wr_valid_o   (wr_valid),
      .wr_addr_o    (wr_addr),
      .wr_k_o       (wr_k),
      .wr_pos_o     (wr_pos),
      .wr_b_first_o (wr_b_first),
      .wr_b_count_o (wr_b_count),
      .full_o       (half_full),
      .start_rec_o  (start_rec),
      .row_end_o    (row_end),
      .release_i    (half_release),
      .fill_active_o(fill_active),
      .fill_half_o  (fill_half),
      .fill_seen_o  (fill_seen),
      .fill_row_o   (fill_row),
      .byp_valid_o  (byp_valid),
      .byp_ready_i  (byp_ready),
      .byp_o        (byp),
      .idle_o       (load_idle)
  );

  irz_gemm_merge_core u_core (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .flush_i      (flush),
      .wr_valid_i   (wr_valid),
      .wr_addr_i    (wr_addr),
      .wr_k_i       (wr_k),
      .wr_pos_i     (wr_pos),
      .wr_b_first_i (wr_b_first),
      .wr_b_count_i (wr_b_count),
      .full_i       (half_full),
      .start_rec_i  (start_rec),
      .row_end_i    (row_end),
      .release_o    (half_release),
      .fill_active_i(fill_active),
      .fill_half_i  (fill_half),
      .fill_seen_i  (fill_seen),
      .fill_row_i   (fill_row),
      .byp_valid_i  (byp_valid),
      .byp_ready_o  (byp_ready),
      .byp_i        (byp),
      .grp_valid_o  (grp_valid),
      .grp_ready_i  (grp_ready),
      .grp_o        (grp),
      .grp_first_o  (grp_first),
      .grp_last_o   (grp_last),
      .idle_o       (core_idle)
  );

  irz_gemm_merge_out #(
      .Cfg(Cfg)
  ) u_out (
      .clk_i               (clk_i),
      .rst_ni              (rst_ni),
      .flush_i             (flush),
      .k_last_i            (k_last_q),
      .k_tail_i            (k_tail_q),
      .fp64_i              (fp64_q),
      .symbolic_i          (symbolic_q),
      .grp_valid_i         (grp_valid),
      .grp_ready_o         (grp_ready),
      .grp_i               (grp),
      .grp_first_i         (grp_first),
      .grp_last_i          (grp_last),
      .range_job_valid_o   (range_job_valid),
      .range_job_ready_i   (range_job_ready),
      .range_job_first_o   (range_job_first),
      .range_job_count_o   (range_job_count),
      .range_job_col_base_o(range_job_col_base),
      .range_job_col_end_o (range_job_col_end),
      .range_valid_i       (range_valid),
      .range_ready_o       (range_ready),
      .range_first_i       (range_first),
      .range_count_i       (range_count),
      .range_beyond_valid_i(range_beyond_valid),
      .range_beyond_i      (range_beyond),
      .col_job_valid_o     (col_job_valid),
      .col_job_ready_i     (col_job_ready),
      .col_job_first_o     (col_job_first),
      .col_job_count_o     (col_job_count),
      .aload_valid_o       (aload_valid_o),
      .aload_ready_i       (aload_ready_i),
      .aload_o             (aload_o),
      .feed_valid_o        (feed_valid_o),
      .feed_ready_i        (feed_ready_i),
      .feed_o              (feed_o),
      .kgrp_valid_o        (kgrp_valid_o),
      .kgrp_ready_i        (kgrp_ready_i),
      .kgrp_o              (kgrp_o),
      .pass_valid_o        (pass_valid_o),
      .pass_ready_i        (pass_ready_i),
      .pass_base_o         (pass_base_o),
      .idle_o              (out_idle)
  );

  irz_gemm_merge_walk #(
      .Cfg(Cfg)
  ) u_walk (
      .clk_i               (clk_i),
      .rst_ni              (rst_ni),
      .flush_i             (flush),
      .colidx_base_i       (cmd_i.desc.b_colidx),
      .nb_i                (cmd_i.nb),
      .b_nnz_i             (cmd_i.desc.b_nnz),
      .range_job_valid_i   (range_job_valid),
      .range_job_ready_o   (range_job_ready),
      .range_job_first_i   (range_job_first),
      .range_job_count_i   (range_job_count),
      .range_job_col_base_i(range_job_col_base),
      .range_job_col_end_i (range_job_col_end),
      .range_valid_o       (range_valid),
      .range_ready_i       (range_ready),
      .range_first_o       (range_first),
      .range_count_o       (range_count),
      .range_beyond_valid_o(range_beyond_valid),
      .range_beyond_o      (range_beyond),
      .col_job_valid_i     (col_job_valid),
      .col_job_ready_o     (col_job_ready),
      .col_job_first_i     (col_job_first),
      .col_job_count_i     (col_job_count),
      .bcol_valid_o        (bcol_valid_o),
      .bcol_ready_i        (bcol_ready_i),
      .bcol_o              (bcol_o),
      .rd_req_valid_o      (bwalk_rd_req_valid_o),
      .rd_req_ready_i      (bwalk_rd_req_ready_i),
      .rd_req_o            (bwalk_rd_req_o),
      .rd_rsp_valid_i      (bwalk_rd_rsp_valid_i),
      .rd_rsp_ready_o      (bwalk_rd_rsp_ready_o),
      .rd_rsp_i            (bwalk_rd_rsp_i),
      .err_valid_o         (err_valid_o),
      .err_o               (err_o),
      .idle_o              (walk_idle)
  );

  assign idle_o = load_idle && core_idle && out_idle && walk_idle;

`ifndef SYNTHESIS
  property p_aload_hold;
    @(posedge clk_i) disable iff (!rst_ni || flush)
        aload_valid_o && !aload_ready_i |=> aload_valid_o && $stable(
        aload_o
    );
  endproperty
  assert property (p_aload_hold);

  property p_feed_hold;
    @(posedge clk_i) disable iff (!rst_ni || flush)
        feed_valid_o && !feed_ready_i |=> feed_valid_o && $stable(
        feed_o
    );
  endproperty
  assert property (p_feed_hold);

  property p_kgrp_hold;
    @(posedge clk_i) disable iff (!rst_ni || flush)
        kgrp_valid_o && !kgrp_ready_i |=> kgrp_valid_o && $stable(
        kgrp_o
    );
  endproperty
  assert property (p_kgrp_hold);

  property p_kill_clears;
    @(posedge clk_i) disable iff (!rst_ni) kill_i |=> !feed_valid_o && !kgrp_valid_o &&
        !bcol_valid_o && !aload_valid_o && !bwalk_rd_req_valid_o;
  endproperty
  assert property (p_kill_clears);
`endif

endmodule
