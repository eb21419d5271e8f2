module irz_spgemm_top #(
    parameter irz_pkg::irz_cfg_t Cfg = irz_pkg::IrzDefaultCfg,
    parameter type apb_req_t = irz_pkg::apb_req_t,
    parameter type apb_rsp_t = irz_pkg::apb_rsp_t,
    parameter type rd_req_t = irz_pkg::axi_rd_req_t,
    parameter type rd_rsp_t = irz_pkg::axi_rd_rsp_t,
    parameter type wr_req_t = irz_pkg::axi_wr_req_t,
    parameter type wr_rsp_t = irz_pkg::axi_wr_rsp_t
) (
    input  logic     clk_i,
    input  logic     rst_ni,
    input  apb_req_t apb_req_i,
    output apb_rsp_t apb_rsp_o,
    output rd_req_t  axi_rd_req_o[4],
    input  rd_rsp_t  axi_rd_rsp_i[4],
    output wr_req_t  axi_wr_req_o[2],
    input  wr_rsp_t  axi_wr_rsp_i[2],
    output logic     irq_o
);

  import irz_pkg::*;

  localparam int unsigned NumUnits = Cfg.NumUnits;
  localparam int unsigned NumErrSources = 4;
  localparam int unsigned ErrRead = 0;
  localparam int unsigned ErrWrite = 1;
  localparam int unsigned ErrMeta = 2;
  localparam int unsigned ErrConvert = 3;
  localparam int unsigned NumFill = 4;

  if (Cfg.NumRdPorts != 4 || Cfg.NumWrPorts != 2) begin : gen_port_check
    $error("irz_spgemm_top: the port lists are fixed at four read and two write ports");
  end

  logic rst_n;
  logic glue_rst_n;

  // command broadcast
  logic cmd_start;
  irz_cmd_t cmd;
  logic kill;
  logic units_idle;
  logic [NumErrSources-1:0] err_valid;
  irz_err_t err[NumErrSources];
  logic flag_invalid;
  logic flag_overflow;

  // unit status
  logic rd_idle;
  logic wr_idle;
  logic meta_idle;
  logic spmv_idle;
  logic array_idle;
  logic spmv_flag_invalid;
  logic spmv_flag_overflow;
  logic array_flag_invalid;
  logic array_flag_overflow;
  logic bcache_idle;
  logic feed_idle;
  logic accum_idle;
  logic out_idle;
  logic [NumUnits-1:0] unit_busy;
  logic [2:0] busy_units;
  logic [63:0] out_count;
  logic out_cap_overflow;
  logic convert_idle;
  logic [63:0] convert_count;
  logic convert_cap_overflow;
  logic vec_idle;
  logic vec_flag_invalid;
  logic vec_flag_overflow;
  logic [63:0] vec_result;
  logic spmm_src_idle;
  logic spmm_gather_idle;

  // command routing of shared links, loaded with the start
  logic spmm_sel_q;
  logic convert_sel_q;
  logic dot_sel_q;

  // port handshakes before the reset gate
  apb_rsp_t apb_rsp;
  rd_req_t rd_axi_req[4];
  wr_req_t wr_axi_req[2];

  // records
  logic rec_valid;
  logic rec_ready;
  irz_rec_req_t rec;
  logic rec_done;
  logic rec_err;

  // read clients
  logic [NumRdClients-1:0] rd_req_valid;
  logic [NumRdClients-1:0] rd_req_ready;
  irz_rd_req_t rd_req[NumRdClients];
  logic [NumRdClients-1:0] rd_rsp_valid;
  logic [NumRdClients-1:0] rd_rsp_ready;
  irz_rd_rsp_t rd_rsp[NumRdClients];

  // write clients
  logic [NumWrClients-1:0] wr_valid;
  logic [NumWrClients-1:0] wr_ready;
  irz_wr_beat_t wr_beat[NumWrClients];

  // spmv links
  irz_spmv_row_t spmv_row;
  irz_spmv_idx_req_t spmv_idx_req;
  irz_spmv_idx_beat_t spmv_idx;
  logic [NumUnits-1:0] prod_valid;
  logic [NumUnits-1:0] prod_ready;
  irz_spmv_prod_t prod[NumUnits];
  logic [RawVecW-1:0] prod_sum[NumUnits];
  logic [NumUnits-1:0] res_valid;
  irz_spmv_sum_t res[NumUnits];

  // spgemm links
  logic aload_valid;
  logic aload_ready;
  irz_gemm_aload_t aload;
  logic feed_valid;
  logic feed_ready;
  irz_gemm_feed_t feed;
  logic kgrp_valid;
  logic kgrp_ready;
  irz_gemm_kgrp_t kgrp;
  logic bcol_valid;
  logic bcol_ready;
  irz_gemm_bcol_t bcol;
  logic bblk_valid;
  logic bblk_ready;
  irz_gemm_bblk_t bblk;
  logic grp_valid;
  logic grp_ready;
  irz_grp_load_t grp;
  logic [NumUnits-1:0] bjob_valid;
  logic [NumUnits-1:0] bjob_ready;
  irz_bjob_t bjob[NumUnits];
  logic wctl_valid;
  logic wctl_ready;
  irz_gemm_wctl_t wctl;
  logic [NumUnits-1:0] acc_req_valid;
  logic [NumUnits-1:0] acc_req_ready;
  irz_blk_tag_t acc_req_tag[NumUnits];
  logic [AccBlockW-1:0] acc_sum[NumUnits];
  logic [NumUnits-1:0] acc_res_valid;
  irz_blk_sum_t acc_res[NumUnits];
  logic cblk_valid;
  logic cblk_ready;
  irz_gemm_cblk_t cblk;

  // links as seen by their sources before the spmm routing
  logic meta_spmv_row_valid;
  logic meta_spmv_row_ready;
  logic meta_idx_req_valid;
  logic meta_idx_req_ready;
  logic meta_idx_valid;
  logic meta_idx_ready;
  logic gemm_aload_valid;
  logic gemm_aload_ready;
  irz_gemm_aload_t gemm_aload;
  logic gemm_feed_valid;
  logic gemm_feed_ready;
  irz_gemm_feed_t gemm_feed;
  logic bcache_bblk_valid;
  logic bcache_bblk_ready;
  irz_gemm_bblk_t bcache_bblk;
  logic out_cblk_ready;
  logic spmv_idx_req_valid_path;
  logic spmv_idx_ready_path;
  logic spmv_row_ready_path;
  irz_spmv_idx_req_t spmv_idx_req_path;

  // spmm links
  logic spmm_row_ready;
  logic spmm_idx_req_valid;
  irz_spmv_idx_req_t spmm_idx_req;
  logic spmm_idx_ready;
  logic spmm_aload_valid;
  irz_gemm_aload_t spmm_aload;
  logic spmm_feed_valid;
  irz_gemm_feed_t spmm_feed;
  logic breq_valid;
  logic breq_ready;
  irz_spmm_breq_t breq;
  logic spmm_bblk_valid;
  irz_gemm_bblk_t spmm_bblk;
  logic spmm_cblk_ready;

  // shared read channels of the bcache fills and the spmm gather
  logic [NumFill-1:0] fill_req_valid;
  irz_rd_req_t fill_req[NumFill];
  logic [NumFill-1:0] fill_rsp_ready;
  logic [NumFill-1:0] gather_req_valid;
  irz_rd_req_t gather_req[NumFill];
  logic [NumFill-1:0] gather_rsp_ready;

  // reset
  irz_rst_sync u_rst_sync (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .rst_no(rst_n)
  );

  // the glue leaves reset with the units
  irz_rst_stage u_glue_rst_stage (
      .clk_i (clk_i),
      .rst_ni(rst_n),
      .rst_no(glue_rst_n)
  );

  // port handshakes stay low until the units leave reset
  always_comb begin
    apb_rsp_o = apb_rsp;
    apb_rsp_o.pready = apb_rsp.pready && glue_rst_n;
  end

  for (genvar port = 0; port < Cfg.NumRdPorts; port++) begin : gen_rd_gate
    always_comb begin
      axi_rd_req_o[port] = rd_axi_req[port];
      axi_rd_req_o[port].ar_valid = rd_axi_req[port].ar_valid && glue_rst_n;
      axi_rd_req_o[port].r_ready = rd_axi_req[port].r_ready && glue_rst_n;
    end
  end

  for (genvar port = 0; port < Cfg.NumWrPorts; port++) begin : gen_wr_gate
    always_comb begin
      axi_wr_req_o[port] = wr_axi_req[port];
      axi_wr_req_o[port].aw_valid = wr_axi_req[port].aw_valid && glue_rst_n;
      axi_wr_req_o[port].w_valid = wr_axi_req[port].w_valid && glue_rst_n;
      axi_wr_req_o[port].b_ready = wr_axi_req[port].b_ready && glue_rst_n;
    end
  end

  // command processor
  irz_cmd_proc #(
      .Cfg          (Cfg),
      .apb_req_t    (apb_req_t),
      .apb_rsp_t    (apb_rsp_t),
      .NumErrSources(NumErrSources)
  ) u_cmd_proc (
      .clk_i          (clk_i),
      .rst_ni         (rst_n),
      .apb_req_i      (apb_req_i),
      .apb_rsp_o      (apb_rsp),
      .irq_o          (irq_o),
      .cmd_start_o    (cmd_start),
      .cmd_o          (cmd),
      .kill_o         (kill),
      .units_idle_i   (units_idle),
      .err_valid_i    (err_valid),
      .err_i          (err),
      .flag_invalid_i (flag_invalid),
      .flag_overflow_i(flag_overflow),
      .count_i        (convert_sel_q ? convert_count : out_count),
      .result_i       (dot_sel_q ? vec_result : '0),
      .cap_overflow_i (convert_sel_q ? convert_cap_overflow : out_cap_overflow),
      .perf_busy_i    (busy_units),
      .rec_valid_o    (rec_valid),
      .rec_ready_i    (rec_ready),
      .rec_o          (rec),
      .rec_done_i     (rec_done),
      .rec_err_i      (rec_err)
  );

  assign units_idle = rd_idle && wr_idle && meta_idle && spmv_idle && array_idle && bcache_idle &&
                      feed_idle && accum_idle && out_idle && convert_idle && vec_idle &&
                      spmm_src_idle && spmm_gather_idle;
  assign flag_invalid = spmv_flag_invalid || array_flag_invalid || vec_flag_invalid;
  assign flag_overflow = spmv_flag_overflow || array_flag_overflow || vec_flag_overflow;

  // the units see the start a cycle later, so the routing is settled before any of them acts
  always_ff @(posedge clk_i or negedge glue_rst_n) begin
    if (!glue_rst_n) begin
      spmm_sel_q    <= 1'b0;
      convert_sel_q <= 1'b0;
      dot_sel_q     <= 1'b0;
    end else if (cmd_start) begin
      spmm_sel_q    <= irz_opcode_e'(cmd.desc.opcode) == OpSpmm;
      convert_sel_q <= irz_opcode_e'(cmd.desc.opcode) == OpConvert;
      dot_sel_q     <= irz_opcode_e'(cmd.desc.opcode) == OpDot;
    end
  end

  // read engine
  irz_rd_engine #(
      .Cfg       (Cfg),
      .axi_req_t (rd_req_t),
      .axi_rsp_t (rd_rsp_t),
      .NumClients(NumRdClients)
  ) u_rd_engine (
      .clk_i      (clk_i),
      .rst_ni     (rst_n),
      .kill_i     (kill),
      .idle_o     (rd_idle),
      .err_valid_o(err_valid[ErrRead]),
      .err_o      (err[ErrRead]),
      .req_valid_i(rd_req_valid),
      .req_ready_o(rd_req_ready),
      .req_i      (rd_req),
      .rsp_valid_o(rd_rsp_valid),
      .rsp_ready_i(rd_rsp_ready),
      .rsp_o      (rd_rsp),
      .axi_req_o  (rd_axi_req),
      .axi_rsp_i  (axi_rd_rsp_i)
  );

  // write engine
  irz_wr_engine #(
      .Cfg       (Cfg),
      .axi_req_t (wr_req_t),
      .axi_rsp_t (wr_rsp_t),
      .NumClients(NumWrClients)
  ) u_wr_engine (
      .clk_i       (clk_i),
      .rst_ni      (rst_n),
      .cmd_start_i (cmd_start),
      .cmd_i       (cmd),
      .kill_i      (kill),
      .idle_o      (wr_idle),
      .err_valid_o (err_valid[ErrWrite]),
      .err_o       (err[ErrWrite]),
      .beat_valid_i(wr_valid),
      .beat_ready_o(wr_ready),
      .beat_i      (wr_beat),
      .rec_valid_i (rec_valid),
      .rec_ready_o (rec_ready),
      .rec_i       (rec),
      .rec_done_o  (rec_done),
      .rec_err_o   (rec_err),
      .rec_idle_o  (),
      .axi_req_o   (wr_axi_req),
      .axi_rsp_i   (axi_wr_rsp_i)
  );

  // metadata fetcher
  irz_meta_fetch #(
      .Cfg(Cfg)
  ) u_meta_fetch (
      .clk_i               (clk_i),
      .rst_ni              (rst_n),
      .cmd_start_i         (cmd_start),
      .cmd_i               (cmd),
      .kill_i              (kill),
      .idle_o              (meta_idle),
      .err_valid_o         (err_valid[ErrMeta]),
      .err_o               (err[ErrMeta]),
      .row_rd_req_valid_o  (rd_req_valid[RdMetaRow]),
      .row_rd_req_ready_i  (rd_req_ready[RdMetaRow]),
      .row_rd_req_o        (rd_req[RdMetaRow]),
      .row_rd_rsp_valid_i  (rd_rsp_valid[RdMetaRow]),
      .row_rd_rsp_ready_o  (rd_rsp_ready[RdMetaRow]),
      .row_rd_rsp_i        (rd_rsp[RdMetaRow]),
      .idx_rd_req_valid_o  (rd_req_valid[RdMetaIdx]),
      .idx_rd_req_ready_i  (rd_req_ready[RdMetaIdx]),
      .idx_rd_req_o        (rd_req[RdMetaIdx]),
      .idx_rd_rsp_valid_i  (rd_rsp_valid[RdMetaIdx]),
      .idx_rd_rsp_ready_o  (rd_rsp_ready[RdMetaIdx]),
      .idx_rd_rsp_i        (rd_rsp[RdMetaIdx]),
      .spmv_row_valid_o    (meta_spmv_row_valid),
      .spmv_row_ready_i    (meta_spmv_row_ready),
      .spmv_row_o          (spmv_row),
      .spmv_idx_req_valid_i(meta_idx_req_valid),
      .spmv_idx_req_ready_o(meta_idx_req_ready),
      .spmv_idx_req_i      (spmv_idx_req),
      .spmv_idx_valid_o    (meta_idx_valid),
      .spmv_idx_ready_i    (meta_idx_ready),
      .spmv_idx_o          (spmv_idx),
      .btab_rd_req_valid_o (rd_req_valid[RdMetaB]),
      .btab_rd_req_ready_i (rd_req_ready[RdMetaB]),
      .btab_rd_req_o       (rd_req[RdMetaB]),
      .btab_rd_rsp_valid_i (rd_rsp_valid[RdMetaB]),
      .btab_rd_rsp_ready_o (rd_rsp_ready[RdMetaB]),
      .btab_rd_rsp_i       (rd_rsp[RdMetaB]),
      .bwalk_rd_req_valid_o(rd_req_valid[RdMetaBWalk]),
      .bwalk_rd_req_ready_i(rd_req_ready[RdMetaBWalk]),
      .bwalk_rd_req_o      (rd_req[RdMetaBWalk]),
      .bwalk_rd_rsp_valid_i(rd_rsp_valid[RdMetaBWalk]),
      .bwalk_rd_rsp_ready_o(rd_rsp_ready[RdMetaBWalk]),
      .bwalk_rd_rsp_i      (rd_rsp[RdMetaBWalk]),
      .aload_valid_o       (gemm_aload_valid),
      .aload_ready_i       (gemm_aload_ready),
      .aload_o             (gemm_aload),
      .feed_valid_o        (gemm_feed_valid),
      .feed_ready_i        (gemm_feed_ready),
      .feed_o              (gemm_feed),
      .kgrp_valid_o        (kgrp_valid),
      .kgrp_ready_i        (kgrp_ready),
      .kgrp_o              (kgrp),
      .bcol_valid_o        (bcol_valid),
      .bcol_ready_i        (bcol_ready),
      .bcol_o              (bcol)
  );

  // b block-row cache
  irz_bcache #(
      .Cfg(Cfg)
  ) u_bcache (
      .clk_i              (clk_i),
      .rst_ni             (rst_n),
      .cmd_start_i        (cmd_start),
      .cmd_i              (cmd),
      .kill_i             (kill),
      .idle_o             (bcache_idle),
      .kgrp_valid_i       (kgrp_valid),
      .kgrp_ready_o       (kgrp_ready),
      .kgrp_i             (kgrp),
      .bcol_valid_i       (bcol_valid),
      .bcol_ready_o       (bcol_ready),
      .bcol_i             (bcol),
      .fill_rd_req_valid_o(fill_req_valid),
      .fill_rd_req_ready_i(rd_req_ready[RdBcache3:RdBcache0] & {NumFill{!spmm_sel_q}}),
      .fill_rd_req_o      (fill_req),
      .fill_rd_rsp_valid_i(rd_rsp_valid[RdBcache3:RdBcache0] & {NumFill{!spmm_sel_q}}),
      .fill_rd_rsp_ready_o(fill_rsp_ready),
      .fill_rd_rsp_i      (rd_rsp[RdBcache0:RdBcache3]),
      .bblk_valid_o       (bcache_bblk_valid),
      .bblk_ready_i       (bcache_bblk_ready),
      .bblk_o             (bcache_bblk)
  );

  // a window buffer and dispatcher
  irz_gemm_feed #(
      .Cfg(Cfg)
  ) u_gemm_feed (
      .clk_i           (clk_i),
      .rst_ni          (rst_n),
      .cmd_start_i     (cmd_start),
      .cmd_i           (cmd),
      .kill_i          (kill),
      .idle_o          (feed_idle),
      .aload_valid_i   (aload_valid),
      .aload_ready_o   (aload_ready),
      .aload_i         (aload),
      .feed_valid_i    (feed_valid),
      .feed_ready_o    (feed_ready),
      .feed_i          (feed),
      .bblk_valid_i    (bblk_valid),
      .bblk_ready_o    (bblk_ready),
      .bblk_i          (bblk),
      .a_rd_req_valid_o(rd_req_valid[RdALoad]),
      .a_rd_req_ready_i(rd_req_ready[RdALoad]),
      .a_rd_req_o      (rd_req[RdALoad]),
      .a_rd_rsp_valid_i(rd_rsp_valid[RdALoad]),
      .a_rd_rsp_ready_o(rd_rsp_ready[RdALoad]),
      .a_rd_rsp_i      (rd_rsp[RdALoad]),
      .grp_valid_o     (grp_valid),
      .grp_ready_i     (grp_ready),
      .grp_o           (grp),
      .bjob_valid_o    (bjob_valid),
      .bjob_ready_i    (bjob_ready),
      .bjob_o          (bjob),
      .wctl_valid_o    (wctl_valid),
      .wctl_ready_i    (wctl_ready),
      .wctl_o          (wctl)
  );

  // accumulator
  irz_accum #(
      .Cfg(Cfg)
  ) u_accum (
      .clk_i          (clk_i),
      .rst_ni         (rst_n),
      .cmd_start_i    (cmd_start),
      .cmd_i          (cmd),
      .kill_i         (kill),
      .idle_o         (accum_idle),
      .wctl_valid_i   (wctl_valid),
      .wctl_ready_o   (wctl_ready),
      .wctl_i         (wctl),
      .acc_req_valid_i(acc_req_valid),
      .acc_req_ready_o(acc_req_ready),
      .acc_req_tag_i  (acc_req_tag),
      .acc_sum_o      (acc_sum),
      .acc_res_valid_i(acc_res_valid),
      .acc_res_i      (acc_res),
      .cblk_valid_o   (cblk_valid),
      .cblk_ready_i   (cblk_ready),
      .cblk_o         (cblk)
  );

  // output assembler
  irz_out_asm #(
      .Cfg(Cfg)
  ) u_out_asm (
      .clk_i         (clk_i),
      .rst_ni        (rst_n),
      .cmd_start_i   (cmd_start),
      .cmd_i         (cmd),
      .kill_i        (kill),
      .idle_o        (out_idle),
      .cblk_valid_i  (cblk_valid && !spmm_sel_q),
      .cblk_ready_o  (out_cblk_ready),
      .cblk_i        (cblk),
      .wr_valid_o    (wr_valid[WrOutAsm]),
      .wr_ready_i    (wr_ready[WrOutAsm]),
      .wr_o          (wr_beat[WrOutAsm]),
      .count_o       (out_count),
      .cap_overflow_o(out_cap_overflow)
  );

  // spmv path
  irz_spmv_path #(
      .Cfg(Cfg)
  ) u_spmv_path (
      .clk_i              (clk_i),
      .rst_ni             (rst_n),
      .cmd_start_i        (cmd_start),
      .cmd_i              (cmd),
      .kill_i             (kill),
      .idle_o             (spmv_idle),
      .flag_invalid_o     (spmv_flag_invalid),
      .flag_overflow_o    (spmv_flag_overflow),
      .row_valid_i        (meta_spmv_row_valid && !spmm_sel_q),
      .row_ready_o        (spmv_row_ready_path),
      .row_i              (spmv_row),
      .idx_req_valid_o    (spmv_idx_req_valid_path),
      .idx_req_ready_i    (meta_idx_req_ready && !spmm_sel_q),
      .idx_req_o          (spmv_idx_req_path),
      .idx_valid_i        (meta_idx_valid && !spmm_sel_q),
      .idx_ready_o        (spmv_idx_ready_path),
      .idx_i              (spmv_idx),
      .a_rd_req_valid_o   (rd_req_valid[RdSpmvA3:RdSpmvA0]),
      .a_rd_req_ready_i   (rd_req_ready[RdSpmvA3:RdSpmvA0]),
      .a_rd_req_o         (rd_req[RdSpmvA0:RdSpmvA3]),
      .a_rd_rsp_valid_i   (rd_rsp_valid[RdSpmvA3:RdSpmvA0]),
      .a_rd_rsp_ready_o   (rd_rsp_ready[RdSpmvA3:RdSpmvA0]),
      .a_rd_rsp_i         (rd_rsp[RdSpmvA0:RdSpmvA3]),
      .x_rd_req_valid_o   (rd_req_valid[RdGather1:RdGather0]),
      .x_rd_req_ready_i   (rd_req_ready[RdGather1:RdGather0]),
      .x_rd_req_o         (rd_req[RdGather0:RdGather1]),
      .x_rd_rsp_valid_i   (rd_rsp_valid[RdGather1:RdGather0]),
      .x_rd_rsp_ready_o   (rd_rsp_ready[RdGather1:RdGather0]),
      .x_rd_rsp_i         (rd_rsp[RdGather0:RdGather1]),
      .cblk_valid_i       (cblk_valid && spmm_sel_q),
      .cblk_ready_o       (spmm_cblk_ready),
      .cblk_i             (cblk),
      .yold_rd_req_valid_o(rd_req_valid[RdYOld]),
      .yold_rd_req_ready_i(rd_req_ready[RdYOld]),
      .yold_rd_req_o      (rd_req[RdYOld]),
      .yold_rd_rsp_valid_i(rd_rsp_valid[RdYOld]),
      .yold_rd_rsp_ready_o(rd_rsp_ready[RdYOld]),
      .yold_rd_rsp_i      (rd_rsp[RdYOld]),
      .spmv_valid_o       (prod_valid),
      .spmv_ready_i       (prod_ready),
      .spmv_prod_o        (prod),
      .spmv_sum_o         (prod_sum),
      .spmv_res_valid_i   (res_valid),
      .spmv_res_i         (res),
      .y_wr_valid_o       (wr_valid[WrSpmvY]),
      .y_wr_ready_i       (wr_ready[WrSpmvY]),
      .y_wr_o             (wr_beat[WrSpmvY])
  );

  // block multiply array
  irz_block_array #(
      .Cfg(Cfg)
  ) u_block_array (
      .clk_i           (clk_i),
      .rst_ni          (rst_n),
      .cmd_start_i     (cmd_start),
      .cmd_i           (cmd),
      .kill_i          (kill),
      .idle_o          (array_idle),
      .spmv_valid_i    (prod_valid),
      .spmv_ready_o    (prod_ready),
      .spmv_prod_i     (prod),
      .spmv_sum_i      (prod_sum),
      .spmv_res_valid_o(res_valid),
      .spmv_res_o      (res),
      .grp_valid_i     (grp_valid),
      .grp_ready_o     (grp_ready),
      .grp_i           (grp),
      .bjob_valid_i    (bjob_valid),
      .bjob_ready_o    (bjob_ready),
      .bjob_i          (bjob),
      .acc_req_valid_o (acc_req_valid),
      .acc_req_ready_i (acc_req_ready),
      .acc_req_tag_o   (acc_req_tag),
      .acc_sum_i       (acc_sum),
      .acc_res_valid_o (acc_res_valid),
      .acc_res_o       (acc_res),
      .flag_invalid_o  (array_flag_invalid),
      .flag_overflow_o (array_flag_overflow),
      .unit_busy_o     (unit_busy)
  );

  always_comb begin
    busy_units = '0;
    for (int unsigned unit = 0; unit < NumUnits; unit++) begin
      busy_units = busy_units + 3'(unit_busy[unit]);
    end
  end

  // spmm routing: the spmv row issue, the dispatcher inputs, the fill channels and the drain
  // belong to spmm while an spmm command runs
  assign meta_spmv_row_ready = spmm_sel_q ? spmm_row_ready : spmv_row_ready_path;
  assign meta_idx_req_valid = spmm_sel_q ? spmm_idx_req_valid : spmv_idx_req_valid_path;
  assign spmv_idx_req = spmm_sel_q ? spmm_idx_req : spmv_idx_req_path;
  assign meta_idx_ready = spmm_sel_q ? spmm_idx_ready : spmv_idx_ready_path;

  assign aload_valid = spmm_sel_q ? spmm_aload_valid : gemm_aload_valid;
  assign aload = spmm_sel_q ? spmm_aload : gemm_aload;
  assign gemm_aload_ready = aload_ready && !spmm_sel_q;
  assign feed_valid = spmm_sel_q ? spmm_feed_valid : gemm_feed_valid;
  assign feed = spmm_sel_q ? spmm_feed : gemm_feed;
  assign gemm_feed_ready = feed_ready && !spmm_sel_q;
  assign bblk_valid = spmm_sel_q ? spmm_bblk_valid : bcache_bblk_valid;
  assign bblk = spmm_sel_q ? spmm_bblk : bcache_bblk;
  assign bcache_bblk_ready = bblk_ready && !spmm_sel_q;
  assign cblk_ready = spmm_sel_q ? spmm_cblk_ready : out_cblk_ready;

  for (genvar fill = 0; fill < NumFill; fill++) begin : gen_fill_route
    assign rd_req_valid[int'(RdBcache0)+fill] = spmm_sel_q ? gather_req_valid[fill] :
                                                           fill_req_valid[fill];
    assign rd_req[int'(RdBcache0)+fill] = spmm_sel_q ? gather_req[fill] : fill_req[fill];
    assign rd_rsp_ready[int'(RdBcache0)+fill] = spmm_sel_q ? gather_rsp_ready[fill] :
                                                           fill_rsp_ready[fill];
  end

  // spmm window source
  irz_spmm_src #(
      .Cfg(Cfg)
  ) u_spmm_src (
      .clk_i          (clk_i),
      .rst_ni         (rst_n),
      .cmd_start_i    (cmd_start),
      .cmd_i          (cmd),
      .kill_i         (kill),
      .idle_o         (spmm_src_idle),
      .row_valid_i    (meta_spmv_row_valid && spmm_sel_q),
      .row_ready_o    (spmm_row_ready),
      .row_i          (spmv_row),
      .idx_req_valid_o(spmm_idx_req_valid),
      .idx_req_ready_i(meta_idx_req_ready && spmm_sel_q),
      .idx_req_o      (spmm_idx_req),
      .idx_valid_i    (meta_idx_valid && spmm_sel_q),
      .idx_ready_o    (spmm_idx_ready),
      .idx_i          (spmv_idx),
      .aload_valid_o  (spmm_aload_valid),
      .aload_ready_i  (aload_ready && spmm_sel_q),
      .aload_o        (spmm_aload),
      .feed_valid_o   (spmm_feed_valid),
      .feed_ready_i   (feed_ready && spmm_sel_q),
      .feed_o         (spmm_feed),
      .breq_valid_o   (breq_valid),
      .breq_ready_i   (breq_ready),
      .breq_o         (breq)
  );

  // spmm dense b gather
  irz_spmm_gather #(
      .Cfg(Cfg)
  ) u_spmm_gather (
      .clk_i         (clk_i),
      .rst_ni        (rst_n),
      .cmd_start_i   (cmd_start),
      .cmd_i         (cmd),
      .kill_i        (kill),
      .idle_o        (spmm_gather_idle),
      .breq_valid_i  (breq_valid),
      .breq_ready_o  (breq_ready),
      .breq_i        (breq),
      .rd_req_valid_o(gather_req_valid),
      .rd_req_ready_i(rd_req_ready[RdBcache3:RdBcache0] & {NumFill{spmm_sel_q}}),
      .rd_req_o      (gather_req),
      .rd_rsp_valid_i(rd_rsp_valid[RdBcache3:RdBcache0] & {NumFill{spmm_sel_q}}),
      .rd_rsp_ready_o(gather_rsp_ready),
      .rd_rsp_i      (rd_rsp[RdBcache0:RdBcache3]),
      .bblk_valid_o  (spmm_bblk_valid),
      .bblk_ready_i  (bblk_ready && spmm_sel_q),
      .bblk_o        (spmm_bblk)
  );

  // format converter
  irz_convert #(
      .Cfg(Cfg)
  ) u_convert (
      .clk_i         (clk_i),
      .rst_ni        (rst_n),
      .cmd_start_i   (cmd_start),
      .cmd_i         (cmd),
      .kill_i        (kill),
      .idle_o        (convert_idle),
      .err_valid_o   (err_valid[ErrConvert]),
      .err_o         (err[ErrConvert]),
      .rd_req_valid_o(rd_req_valid[RdConvert1:RdConvert0]),
      .rd_req_ready_i(rd_req_ready[RdConvert1:RdConvert0]),
      .rd_req_o      (rd_req[RdConvert0:RdConvert1]),
      .rd_rsp_valid_i(rd_rsp_valid[RdConvert1:RdConvert0]),
      .rd_rsp_ready_o(rd_rsp_ready[RdConvert1:RdConvert0]),
      .rd_rsp_i      (rd_rsp[RdConvert0:RdConvert1]),
      .wr_valid_o    (wr_valid[WrConvert1:WrConvert0]),
      .wr_ready_i    (wr_ready[WrConvert1:WrConvert0]),
      .wr_o          (wr_beat[WrConvert0:WrConvert1]),
      .count_o       (convert_count),
      .cap_overflow_o(convert_cap_overflow)
  );

  // vector unit
  irz_vec_unit #(
      .Cfg(Cfg)
  ) u_vec_unit (
      .clk_i          (clk_i),
      .rst_ni         (rst_n),
      .cmd_start_i    (cmd_start),
      .cmd_i          (cmd),
      .kill_i         (kill),
      .idle_o         (vec_idle),
      .flag_invalid_o (vec_flag_invalid),
      .flag_overflow_o(vec_flag_overflow),
      .rd_req_valid_o (rd_req_valid[RdVecY:RdVecX]),
      .rd_req_ready_i (rd_req_ready[RdVecY:RdVecX]),
      .rd_req_o       (rd_req[RdVecX:RdVecY]),
      .rd_rsp_valid_i (rd_rsp_valid[RdVecY:RdVecX]),
      .rd_rsp_ready_o (rd_rsp_ready[RdVecY:RdVecX]),
      .rd_rsp_i       (rd_rsp[RdVecX:RdVecY]),
      .wr_valid_o     (wr_valid[WrVec]),
      .wr_ready_i     (wr_ready[WrVec]),
      .wr_o           (wr_beat[WrVec]),
      .result_o       (vec_result)
  );

`ifndef SYNTHESIS
  a_no_start_while_busy :
  assert property (@(posedge clk_i) disable iff (!glue_rst_n) cmd_start |-> units_idle)
  else $error("command started while a unit was busy");

  a_shared_links_quiet :
  assert property (@(posedge clk_i) disable iff (!glue_rst_n)
      !(spmm_sel_q ? (fill_req_valid != '0 || gemm_aload_valid || gemm_feed_valid ||
                    bcache_bblk_valid || spmv_idx_req_valid_path)
                 : (gather_req_valid != '0 || spmm_aload_valid || spmm_feed_valid ||
                    spmm_bblk_valid || spmm_idx_req_valid)))
  else $error("a unit drove a shared link outside its own command");

  a_kill_not_at_start :
  assert property (@(posedge clk_i) disable iff (!glue_rst_n) cmd_start |-> !kill)
  else $error("command started during a kill");
`endif

endmodule
