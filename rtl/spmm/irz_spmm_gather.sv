module irz_spmm_gather #(
    parameter irz_pkg::irz_cfg_t Cfg = irz_pkg::IrzDefaultCfg
) (
    input  logic                          clk_i,
    input  logic                          rst_ni,
    input  logic                          cmd_start_i,
    input  irz_pkg::irz_cmd_t             cmd_i,
    input  logic                          kill_i,
    output logic                          idle_o,
    input  logic                          breq_valid_i,
    output logic                          breq_ready_o,
    input  irz_pkg::irz_spmm_breq_t       breq_i,
    // RdBcache0 to RdBcache3, shared with the B cache (idle during SPMM)
    output logic                    [3:0] rd_req_valid_o,
    input  logic                    [3:0] rd_req_ready_i,
    output irz_pkg::irz_rd_req_t          rd_req_o      [4],
    input  logic                    [3:0] rd_rsp_valid_i,
    output logic                    [3:0] rd_rsp_ready_o,
    input  irz_pkg::irz_rd_rsp_t          rd_rsp_i      [4],
    // to irz_gemm_feed, muxed with the B cache's bblk
    output logic                          bblk_valid_o,
    input  logic                          bblk_ready_i,
    output irz_pkg::irz_gemm_bblk_t       bblk_o
);

  import irz_pkg::*;
  import irz_spmm_gather_pkg::*;

  // enough breqs for single-beat rows to use a channel's whole id quota on all four ports
  localparam int unsigned PlanDepth = 2 ** $clog2(4 * rd_quota(Cfg, int'(RdBcache0)));
  localparam int unsigned RowDepth = 4;
  localparam int unsigned BeatDepth = 2;

  logic                                            rst_n;
  logic                                            cmd_start;
  /* verilator lint_off UNUSEDSIGNAL */
  irz_cmd_t                                        cmd;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                                            kill;
  logic                                            clear;
  logic                                            halted_q;
  logic                  [                    1:0] elem_shift_q;

  logic                                            addr_ready;
  logic                                            addr_valid;
  logic                                            addr_busy;
  irz_spmm_gather_plan_t                           addr_plan;
  irz_spmm_gather_row_t                            addr_row      [NumRows];
  logic                                            addr_take;

  logic                                            plan_in_ready;
  logic                                            plan_valid;
  logic                                            plan_ready;
  irz_spmm_gather_plan_t                           plan;
  logic                  [$clog2(PlanDepth+1)-1:0] plan_count;

  logic                  [            NumRows-1:0] row_ready;
  logic                  [            NumRows-1:0] issue_busy;

  logic                  [            NumRows-1:0] beat_in_ready;
  logic                  [            NumRows-1:0] beat_valid;
  logic                  [            NumRows-1:0] beat_ready;
  irz_rd_rsp_t                                     beat          [NumRows];
  axi_data_t                                       beat_data     [NumRows];
  logic                  [            NumRows-1:0] beat_busy;
  logic                  [$clog2(BeatDepth+1)-1:0] beat_count    [NumRows];
  logic                  [            NumRows-1:0] rsp_error;

  logic                                            pack_busy;

  // reset stage and command boundary register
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

  assign clear = kill || cmd_start;

  always_ff @(posedge clk_i or negedge rst_n) begin
    if (!rst_n) begin
      elem_shift_q <= '0;
    end else if (cmd_start) begin
      elem_shift_q <= 2'(elem_shift_in(irz_dtype_e'(cmd.desc.dtype)));
    end
  end

  // row addresses
  irz_spmm_gather_addr u_addr (
      .clk_i       (clk_i),
      .rst_ni      (rst_n),
      .clear_i     (clear),
      .base_i      (desc_x(cmd.desc)),
      .ldb_i       (cmd.desc.ldb),
      .cols_i      (cmd.desc.n),
      .elem_shift_i(elem_shift_q),
      .breq_valid_i(breq_valid_i && !clear),
      .breq_ready_o(addr_ready),
      .breq_i      (breq_i),
      .out_valid_o (addr_valid),
      .out_ready_i (addr_take),
      .plan_o      (addr_plan),
      .row_o       (addr_row),
      .busy_o      (addr_busy)
  );

  // breqs offered during a kill are dropped, and none is taken in the start cycle
  assign breq_ready_o = (addr_ready && !cmd_start) || kill;

  // a breq leaves the pipe only when its plan and every row it reads have room
  assign addr_take = addr_valid && plan_in_ready && (&(row_ready | ~addr_plan.kmask));

  irz_fifo_ram #(
      .T    (irz_spmm_gather_plan_t),
      .Depth(PlanDepth)
  ) u_plan (
      .clk_i      (clk_i),
      .rst_ni     (rst_n),
      .flush_i    (clear),
      .in_valid_i (addr_take),
      .in_ready_o (plan_in_ready),
      .in_data_i  (addr_plan),
      .out_valid_o(plan_valid),
      .out_ready_i(plan_ready),
      .out_data_o (plan),
      .count_o    (plan_count)
  );

  // one read channel per element row
  for (genvar r = 0; r < NumRows; r++) begin : gen_row
    irz_spmm_gather_issue #(
        .RowDepth(RowDepth)
    ) u_issue (
        .clk_i         (clk_i),
        .rst_ni        (rst_n),
        .clear_i       (clear),
        .kill_i        (kill),
        .halt_i        (halted_q),
        .row_valid_i   (addr_take && addr_plan.kmask[r]),
        .row_ready_o   (row_ready[r]),
        .row_i         (addr_row[r]),
        .rd_req_valid_o(rd_req_valid_o[r]),
        .rd_req_ready_i(rd_req_ready_i[r]),
        .rd_req_o      (rd_req_o[r]),
        .busy_o        (issue_busy[r])
    );

    irz_fifo #(
        .T    (irz_rd_rsp_t),
        .Depth(BeatDepth)
    ) u_beats (
        .clk_i      (clk_i),
        .rst_ni     (rst_n),
        .flush_i    (clear),
        .in_valid_i (rd_rsp_valid_i[r] && !kill),
        .in_ready_o (beat_in_ready[r]),
        .in_data_i  (rd_rsp_i[r]),
        .out_valid_o(beat_valid[r]),
        .out_ready_i(beat_ready[r]),
        .out_data_o (beat[r]),
        .count_o    (beat_count[r])
    );

    // data returned during a kill is dropped
    assign rd_rsp_ready_o[r] = beat_in_ready[r] || kill;
    assign beat_data[r] = beat[r].data;
    assign beat_busy[r] = (beat_count[r] != '0);
    assign rsp_error[r] = rd_rsp_valid_i[r] && beat_in_ready[r] && rd_rsp_i[r].err;
  end

  // issue and assembly stop at a read error and wait for the kill, because the read engine
  // reports the error
  always_ff @(posedge clk_i or negedge rst_n) begin
    if (!rst_n) begin
      halted_q <= 1'b0;
    end else if (clear) begin
      halted_q <= 1'b0;
    end else if (rsp_error != '0) begin
      halted_q <= 1'b1;
    end
  end

  irz_spmm_gather_pack u_pack (
      .clk_i       (clk_i),
      .rst_ni      (rst_n),
      .clear_i     (clear),
      .halt_i      (halted_q),
      .elem_shift_i(elem_shift_q),
      .plan_valid_i(plan_valid),
      .plan_ready_o(plan_ready),
      .plan_i      (plan),
      .beat_valid_i(beat_valid),
      .beat_ready_o(beat_ready),
      .beat_i      (beat_data),
      .bblk_valid_o(bblk_valid_o),
      .bblk_ready_i(bblk_ready_i),
      .bblk_o      (bblk_o),
      .busy_o      (pack_busy)
  );

  assign idle_o = !(addr_busy || (plan_count != '0) || (|issue_busy) || (|beat_busy) ||
                    pack_busy || halted_q);

`ifndef SYNTHESIS
  property p_breq_hold;
    @(posedge clk_i) disable iff (!rst_n || kill)
    breq_valid_i && !breq_ready_o |=> breq_valid_i && $stable(
        breq_i
    );
  endproperty
  assert property (p_breq_hold);

  property p_bblk_hold;
    @(posedge clk_i) disable iff (!rst_n || kill)
    bblk_valid_o && !bblk_ready_i |=> bblk_valid_o && $stable(
        bblk_o
    );
  endproperty
  assert property (p_bblk_hold);

  // every beat returned has a request behind it
  longint unsigned owed_q[NumRows];

  always_ff @(posedge clk_i or negedge rst_n) begin
    if (!rst_n) begin
      for (int r = 0; r < NumRows; r++) owed_q[r] <= 0;
    end else if (kill) begin
      for (int r = 0; r < NumRows; r++) owed_q[r] <= 0;
    end else begin
      for (int r = 0; r < NumRows; r++) begin
        owed_q[r] <= owed_q[r] +
            ((rd_req_valid_o[r] && rd_req_ready_i[r]) ? 64'(rd_req_o[r].len) + 64'd1 : 64'd0) -
            ((rd_rsp_valid_i[r] && rd_rsp_ready_o[r]) ? 64'd1 : 64'd0);
      end
    end
  end

  for (genvar r = 0; r < NumRows; r++) begin : gen_owed
    property p_rsp_expected;
      @(posedge clk_i) disable iff (!rst_n || kill) rd_rsp_valid_i[r] |-> owed_q[r] != 0;
    endproperty
    assert property (p_rsp_expected);
  end

  property p_idle_quiet;
    @(posedge clk_i) disable iff (!rst_n) idle_o |-> !bblk_valid_o && (rd_req_valid_o == '0);
  endproperty
  assert property (p_idle_quiet);
`endif

endmodule
