module irz_gemm_feed #(
    parameter irz_pkg::irz_cfg_t Cfg = irz_pkg::IrzDefaultCfg
) (
    input  logic                                        clk_i,
    input  logic                                        rst_ni,
    input  logic                                        cmd_start_i,
    input  irz_pkg::irz_cmd_t                           cmd_i,
    input  logic                                        kill_i,
    output logic                                        idle_o,
    input  logic                                        aload_valid_i,
    output logic                                        aload_ready_o,
    input  irz_pkg::irz_gemm_aload_t                    aload_i,
    input  logic                                        feed_valid_i,
    output logic                                        feed_ready_o,
    input  irz_pkg::irz_gemm_feed_t                     feed_i,
    input  logic                                        bblk_valid_i,
    output logic                                        bblk_ready_o,
    input  irz_pkg::irz_gemm_bblk_t                     bblk_i,
    output logic                                        a_rd_req_valid_o,
    input  logic                                        a_rd_req_ready_i,
    output irz_pkg::irz_rd_req_t                        a_rd_req_o,
    input  logic                                        a_rd_rsp_valid_i,
    output logic                                        a_rd_rsp_ready_o,
    input  irz_pkg::irz_rd_rsp_t                        a_rd_rsp_i,
    output logic                                        grp_valid_o,
    input  logic                                        grp_ready_i,
    output irz_pkg::irz_grp_load_t                      grp_o,
    output logic                     [Cfg.NumUnits-1:0] bjob_valid_o,
    input  logic                     [Cfg.NumUnits-1:0] bjob_ready_i,
    output irz_pkg::irz_bjob_t                          bjob_o          [Cfg.NumUnits],
    output logic                                        wctl_valid_o,
    input  logic                                        wctl_ready_i,
    output irz_pkg::irz_gemm_wctl_t                     wctl_o
);

  import irz_pkg::*;
  import irz_gemm_feed_pkg::*;

  localparam int unsigned HalfBeats = Cfg.AwinBytes / 2 / BeatBytes;
  localparam int unsigned SlotW = $clog2(HalfBeats);
  localparam int unsigned RowW = SlotW - 1;
  localparam int unsigned BaseBeatW = AxiAddrW - 6;

  if (HalfBeats < 4 || 2 ** SlotW != HalfBeats) begin : gen_size_check
    $error("irz_gemm_feed: each A buffer half must be a power of two of at least four beats");
  end

  // reset stage and command boundary
  logic rst_n;
  logic cmd_start;
  // only the opcode, type, dimensions and A values base are used here
  // verilator lint_off UNUSEDSIGNAL
  irz_cmd_t cmd;
  // verilator lint_on UNUSEDSIGNAL
  logic kill;

  irz_rst_stage u_rst_stage (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .rst_no(rst_n)
  );

  irz_cmd_reg u_cmd_reg (
      .clk_i      (clk_i),
      .rst_ni     (rst_n),
      .cmd_start_i(cmd_start_i),
      .cmd_i      (cmd_i),
      .kill_i     (kill_i),
      .cmd_start_o(cmd_start),
      .cmd_o      (cmd),
      .kill_o     (kill)
  );

  // command
  logic flush;
  logic symbolic_q;
  logic [2:0] elem_shift_q;
  logic [BaseBeatW-1:0] base_beat_q;
  logic [BlkDimW-1:0] m_rows_q;
  logic [1:0] m_rem_q;
  logic [BlkDimW-1:0] n_cols_q;
  logic [1:0] n_rem_q;

  assign flush = kill || cmd_start;

  always_ff @(posedge clk_i or negedge rst_n) begin
    if (!rst_n) begin
      symbolic_q   <= 1'b0;
      elem_shift_q <= 3'd2;
    end else if (cmd_start) begin
      symbolic_q   <= (irz_opcode_e'(cmd.desc.opcode) == OpSymbolic);
      elem_shift_q <= elem_shift_in(irz_dtype_e'(cmd.desc.dtype));
    end
  end

  always_ff @(posedge clk_i) begin
    if (cmd_start) begin
      base_beat_q <= cmd.desc.a_values[AxiAddrW-1:6];
      m_rows_q <= BlkDimW'(cmd.desc.m >> 2);
      m_rem_q <= cmd.desc.m[1:0];
      n_cols_q <= BlkDimW'(cmd.desc.n >> 2);
      n_rem_q <= cmd.desc.n[1:0];
    end
  end

  // A window buffer and its loader
  logic [1:0] armed;
  logic [1:0][BeatIdxW-1:0] written;
  logic free_valid;
  logic free_half;
  logic [BeatIdxW-1:0] free_beat;
  logic release_valid;
  logic release_half;
  logic wr_valid;
  logic wr_ready;
  logic wr_half;
  logic [SlotW-1:0] wr_slot;
  logic [AxiDataW-1:0] wr_data;
  logic rd_valid;
  logic rd_half;
  logic [RowW-1:0] rd_row;
  logic [1:0] rd_banks;
  logic [1:0][AxiDataW-1:0] rd_data;
  logic load_idle;

  irz_gemm_feed_load #(
      .Cfg(Cfg)
  ) u_load (
      .clk_i          (clk_i),
      .rst_ni         (rst_n),
      .flush_i        (flush),
      .elem_shift_i   (elem_shift_q),
      .base_beat_i    (base_beat_q),
      .aload_valid_i  (aload_valid_i),
      .aload_ready_o  (aload_ready_o),
      .aload_i        (aload_i),
      .rd_req_valid_o (a_rd_req_valid_o),
      .rd_req_ready_i (a_rd_req_ready_i),
      .rd_req_o       (a_rd_req_o),
      .rd_rsp_valid_i (a_rd_rsp_valid_i),
      .rd_rsp_ready_o (a_rd_rsp_ready_o),
      .rd_rsp_i       (a_rd_rsp_i),
      .armed_o        (armed),
      .written_o      (written),
      .release_valid_i(release_valid),
      .release_half_i (release_half),
      .free_valid_i   (free_valid),
      .free_half_i    (free_half),
      .free_beat_i    (free_beat),
      .wr_valid_o     (wr_valid),
      .wr_ready_i     (wr_ready),
      .wr_half_o      (wr_half),
      .wr_slot_o      (wr_slot),
      .wr_data_o      (wr_data),
      .idle_o         (load_idle)
  );

  irz_gemm_feed_abuf #(
      .Cfg(Cfg)
  ) u_abuf (
      .clk_i     (clk_i),
      .rst_ni    (rst_n),
      .rd_valid_i(rd_valid),
      .rd_half_i (rd_half),
      .rd_row_i  (rd_row),
      .rd_banks_i(rd_banks),
      .rd_data_o (rd_data),
      .wr_valid_i(wr_valid),
      .wr_ready_o(wr_ready),
      .wr_half_i (wr_half),
      .wr_slot_i (wr_slot),
      .wr_data_i (wr_data)
  );

  // group loads
  logic  info_valid;
  logic  info_ready;
  info_t info;
  logic  member_idle;

  irz_gemm_feed_member #(
      .Cfg(Cfg)
  ) u_member (
      .clk_i          (clk_i),
      .rst_ni         (rst_n),
      .flush_i        (flush),
      .symbolic_i     (symbolic_q),
      .elem_shift_i   (elem_shift_q),
      .m_rows_i       (m_rows_q),
      .m_rem_i        (m_rem_q),
      .feed_valid_i   (feed_valid_i),
      .feed_ready_o   (feed_ready_o),
      .feed_i         (feed_i),
      .info_valid_o   (info_valid),
      .info_ready_i   (info_ready),
      .info_o         (info),
      .armed_i        (armed),
      .written_i      (written),
      .free_valid_o   (free_valid),
      .free_half_o    (free_half),
      .free_beat_o    (free_beat),
      .release_valid_o(release_valid),
      .release_half_o (release_half),
      .rd_valid_o     (rd_valid),
      .rd_half_o      (rd_half),
      .rd_row_o       (rd_row),
      .rd_banks_o     (rd_banks),
      .rd_data_i      (rd_data),
      .grp_valid_o    (grp_valid_o),
      .grp_ready_i    (grp_ready_i),
      .grp_o          (grp_o),
      .idle_o         (member_idle)
  );

  // b jobs and window control
  logic dispatch_idle;

  irz_gemm_feed_dispatch #(
      .Cfg(Cfg)
  ) u_dispatch (
      .clk_i       (clk_i),
      .rst_ni      (rst_n),
      .flush_i     (flush),
      .n_cols_i    (n_cols_q),
      .n_rem_i     (n_rem_q),
      .commit_i    (grp_valid_o && grp_ready_i && grp_o.last),
      .info_valid_i(info_valid),
      .info_ready_o(info_ready),
      .info_i      (info),
      .bblk_valid_i(bblk_valid_i),
      .bblk_ready_o(bblk_ready_o),
      .bblk_i      (bblk_i),
      .bjob_valid_o(bjob_valid_o),
      .bjob_ready_i(bjob_ready_i),
      .bjob_o      (bjob_o),
      .wctl_valid_o(wctl_valid_o),
      .wctl_ready_i(wctl_ready_i),
      .wctl_o      (wctl_o),
      .idle_o      (dispatch_idle)
  );

  assign idle_o = load_idle && member_idle && dispatch_idle;

`ifndef SYNTHESIS
  grp_hold_a :
  assert property (@(posedge clk_i) disable iff (!rst_n || flush)
      grp_valid_o && !grp_ready_i |=> grp_valid_o && $stable(
      grp_o
  ));
  no_a_reads_in_symbolic_a :
  assert property (@(posedge clk_i) disable iff (!rst_n)
      symbolic_q |-> !a_rd_req_valid_o && !aload_valid_i);
  start_when_idle_a :
  assert property (@(posedge clk_i) disable iff (!rst_n) cmd_start |-> idle_o);
`endif

endmodule
