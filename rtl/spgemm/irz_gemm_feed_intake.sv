module irz_gemm_feed_intake #(
    parameter irz_pkg::irz_cfg_t Cfg = irz_pkg::IrzDefaultCfg
) (
    input  logic                                                        clk_i,
    input  logic                                                        rst_ni,
    input  logic                                                        flush_i,
    input  logic                     [            irz_pkg::BlkDimW-1:0] n_cols_i,
    input  logic                     [                             1:0] n_rem_i,
    input  logic                                                        commit_i,
    input  logic                                                        info_valid_i,
    output logic                                                        info_ready_o,
    input  irz_gemm_feed_pkg::info_t                                    info_i,
    input  logic                                                        bblk_valid_i,
    output logic                                                        bblk_ready_o,
    input  irz_pkg::irz_gemm_bblk_t                                     bblk_i,
    input  logic                     [                Cfg.NumUnits-1:0] stall_i,
    input  logic                                                        drained_i,
    output logic                                                        take_o,
    output logic                     [                Cfg.NumUnits-1:0] hit_o,
    output logic                                                        last_o,
    output irz_pkg::irz_bjob_t                                          job_o,
    output logic                     [irz_gemm_feed_pkg::GroupSeqW-1:0] group_seq_o,
    output logic                     [irz_gemm_feed_pkg::GroupSeqW-1:0] commit_seq_o,
    output logic                                                        wctl_valid_o,
    input  logic                                                        wctl_ready_i,
    output irz_pkg::irz_gemm_wctl_t                                     wctl_o,
    output logic                                                        idle_o
);

  import irz_pkg::*;
  import irz_gemm_feed_pkg::*;

  localparam int unsigned NumUnits = Cfg.NumUnits;
  localparam int unsigned UnitW = $clog2(NumUnits);

  if (NumUnits != 4) begin : gen_units_check
    $error("irz_gemm_feed_intake: the column to unit map assumes four units");
  end

  // b blocks
  /* verilator lint_off UNUSEDSIGNAL */
  logic [1:0] blk_count;
  /* verilator lint_on UNUSEDSIGNAL */
  logic blk_valid;
  logic blk_ready;
  irz_gemm_bblk_t blk;

  logic bblk_room;

  assign bblk_ready_o = bblk_room && !flush_i;

  irz_fifo #(
      .T    (irz_gemm_bblk_t),
      .Depth(2)
  ) u_bblk_fifo (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (flush_i),
      .in_valid_i (bblk_valid_i && bblk_ready_o),
      .in_ready_o (bblk_room),
      .in_data_i  (bblk_i),
      .out_valid_o(blk_valid),
      .out_ready_i(blk_ready),
      .out_data_o (blk),
      .count_o    (blk_count)
  );

  // window
  logic win_half_q;
  logic [BlkColTagW-1:0] col_base_q;
  irz_gemm_win_t win_q;
  logic [WinProductW-1:0] products_q;
  logic wctl_fire;

  always_comb begin
    wctl_o.finish = (info_i.kind == InfoWinEnd);
    wctl_o.win = (info_i.kind == InfoWinEnd) ? win_q : info_i.win;
    wctl_o.products = (info_i.kind == InfoWinEnd) ? products_q : '0;
  end

  // a window's finish waits until the array has taken every job of the window
  assign wctl_valid_o = info_valid_i && !flush_i &&
      ((info_i.kind == InfoWinStart) || ((info_i.kind == InfoWinEnd) && drained_i));
  assign wctl_fire = wctl_valid_o && wctl_ready_i;

  // job of the current b block
  logic take;
  logic [UnitW-1:0] unit;
  irz_bjob_t job;

  assign unit = UnitW'(blk.col);

  always_comb begin
    job.b = blk.b;
    job.kmask = blk.kmask;
    if (blk.col < n_cols_i) begin
      job.cmask = 4'hf;
    end else if (blk.col == n_cols_i) begin
      job.cmask = edge_mask(n_rem_i);
    end else begin
      job.cmask = 4'h0;
    end
    job.col = blk.col[BlkColTagW-1:0] - col_base_q;
    job.half = win_half_q;
    job.group_buf = info_i.group_buf;
    job.members = info_i.members;
    job.group_done = blk.last;
  end

  logic [GroupSeqW-1:0] group_seq_q;
  logic [GroupSeqW-1:0] commit_seq_q;
  logic [NumUnits-1:0] hit;
  logic active;
  logic stall;

  assign active = info_valid_i && (info_i.kind == InfoGroup) && blk_valid && !flush_i;

  always_comb begin
    for (int unsigned u = 0; u < NumUnits; u++) begin
      hit[u] = (unit == UnitW'(u));
    end
  end

  assign stall = |stall_i;
  assign take = active && !stall;
  assign blk_ready = take;

  // k-group numbers of the jobs and of the committed group loads
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      group_seq_q  <= '0;
      commit_seq_q <= '0;
    end else if (flush_i) begin
      group_seq_q  <= '0;
      commit_seq_q <= '0;
    end else begin
      if (take && blk.last) begin
        group_seq_q <= group_seq_q + GroupSeqW'(1);
      end
      if (commit_i) begin
        commit_seq_q <= commit_seq_q + GroupSeqW'(1);
      end
    end
  end

  assign take_o = take;
  assign hit_o = hit;
  assign last_o = blk.last;
  assign job_o = job;
  assign group_seq_o = group_seq_q;
  assign commit_seq_o = commit_seq_q;

  assign info_ready_o = wctl_fire || (take && blk.last);

  // window state and product count
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      products_q <= '0;
    end else if (flush_i) begin
      products_q <= '0;
    end else if (wctl_fire && (info_i.kind == InfoWinStart)) begin
      products_q <= '0;
    end else if (take) begin
      products_q <= products_q + WinProductW'(info_i.count);
    end
  end

  always_ff @(posedge clk_i) begin
    if (wctl_fire && (info_i.kind == InfoWinStart)) begin
      win_q <= info_i.win;
      win_half_q <= info_i.win.half;
      col_base_q <= info_i.win.col_base[BlkColTagW-1:0];
    end
  end

  assign idle_o = !blk_valid && !info_valid_i && drained_i;

`ifndef SYNTHESIS
  group_seq_range_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni || flush_i)
      GroupSeqW'(group_seq_q - commit_seq_q + GroupSeqW'(8)) < GroupSeqW'(40));
  wctl_hold_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni || flush_i)
      wctl_valid_o && !wctl_ready_i |=> wctl_valid_o && $stable(
      wctl_o
  ));
  blk_only_in_group_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni || flush_i)
      take |-> info_i.kind == InfoGroup);
  no_job_past_window_end_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni || flush_i)
      wctl_fire && wctl_o.finish |-> drained_i);
  column_in_panel_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni || flush_i)
      take |-> blk.col >= win_q.col_base &&
      blk.col - win_q.col_base < (BlkDimW'(acc_half_blocks(
      Cfg, 1'b0
  )) >> win_q.wlog));
`endif

endmodule
