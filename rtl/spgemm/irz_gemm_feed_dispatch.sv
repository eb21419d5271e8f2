module irz_gemm_feed_dispatch #(
    parameter irz_pkg::irz_cfg_t Cfg = irz_pkg::IrzDefaultCfg
) (
    input  logic                                            clk_i,
    input  logic                                            rst_ni,
    input  logic                                            flush_i,
    input  logic                     [irz_pkg::BlkDimW-1:0] n_cols_i,
    input  logic                     [                 1:0] n_rem_i,
    input  logic                                            commit_i,
    input  logic                                            info_valid_i,
    output logic                                            info_ready_o,
    input  irz_gemm_feed_pkg::info_t                        info_i,
    input  logic                                            bblk_valid_i,
    output logic                                            bblk_ready_o,
    input  irz_pkg::irz_gemm_bblk_t                         bblk_i,
    output logic                     [    Cfg.NumUnits-1:0] bjob_valid_o,
    input  logic                     [    Cfg.NumUnits-1:0] bjob_ready_i,
    output irz_pkg::irz_bjob_t                              bjob_o      [Cfg.NumUnits],
    output logic                                            wctl_valid_o,
    input  logic                                            wctl_ready_i,
    output irz_pkg::irz_gemm_wctl_t                         wctl_o,
    output logic                                            idle_o
);

  import irz_pkg::*;
  import irz_gemm_feed_pkg::*;

  localparam int unsigned NumUnits = Cfg.NumUnits;

  logic take;
  logic [NumUnits-1:0] hit;
  logic blk_last;
  irz_bjob_t job;
  logic [GroupSeqW-1:0] group_seq;
  logic [GroupSeqW-1:0] commit_seq;
  logic [NumUnits-1:0] unit_stall;
  logic [NumUnits-1:0] held_valid;
  logic [NumUnits-1:0] queue_valid;
  logic drained;

  irz_gemm_feed_intake #(
      .Cfg(Cfg)
  ) u_intake (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .flush_i     (flush_i),
      .n_cols_i    (n_cols_i),
      .n_rem_i     (n_rem_i),
      .commit_i    (commit_i),
      .info_valid_i(info_valid_i),
      .info_ready_o(info_ready_o),
      .info_i      (info_i),
      .bblk_valid_i(bblk_valid_i),
      .bblk_ready_o(bblk_ready_o),
      .bblk_i      (bblk_i),
      .stall_i     (unit_stall),
      .drained_i   (drained),
      .take_o      (take),
      .hit_o       (hit),
      .last_o      (blk_last),
      .job_o       (job),
      .group_seq_o (group_seq),
      .commit_seq_o(commit_seq),
      .wctl_valid_o(wctl_valid_o),
      .wctl_ready_i(wctl_ready_i),
      .wctl_o      (wctl_o),
      .idle_o      (idle_o)
  );

  // hold register and job queue of each unit
  for (genvar u = 0; u < NumUnits; u++) begin : g_queue
    irz_gemm_feed_job_queue u_job_queue (
        .clk_i        (clk_i),
        .rst_ni       (rst_ni),
        .flush_i      (flush_i),
        .take_i       (take),
        .hit_i        (hit[u]),
        .last_i       (blk_last),
        .job_i        (job),
        .group_seq_i  (group_seq),
        .commit_seq_i (commit_seq),
        .stall_o      (unit_stall[u]),
        .held_valid_o (held_valid[u]),
        .queue_valid_o(queue_valid[u]),
        .bjob_valid_o (bjob_valid_o[u]),
        .bjob_ready_i (bjob_ready_i[u]),
        .bjob_o       (bjob_o[u])
    );
  end

  assign drained = (held_valid == '0) && (queue_valid == '0);

endmodule
