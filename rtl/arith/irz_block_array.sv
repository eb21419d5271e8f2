module irz_block_array #(
    parameter irz_pkg::irz_cfg_t Cfg = irz_pkg::IrzDefaultCfg
) (
    input  logic                                             clk_i,
    input  logic                                             rst_ni,
    input  logic                                             cmd_start_i,
    input  irz_pkg::irz_cmd_t                                cmd_i,
    input  logic                                             kill_i,
    output logic                                             idle_o,
    // spmv products from the spmv path
    input  logic                    [      Cfg.NumUnits-1:0] spmv_valid_i,
    output logic                    [      Cfg.NumUnits-1:0] spmv_ready_o,
    input  irz_pkg::irz_spmv_prod_t                          spmv_prod_i     [Cfg.NumUnits],
    input  logic                    [  irz_pkg::RawVecW-1:0] spmv_sum_i      [Cfg.NumUnits],
    output logic                    [      Cfg.NumUnits-1:0] spmv_res_valid_o,
    output irz_pkg::irz_spmv_sum_t                           spmv_res_o      [Cfg.NumUnits],
    // group operand loads from the a window buffer
    input  logic                                             grp_valid_i,
    output logic                                             grp_ready_o,
    input  irz_pkg::irz_grp_load_t                           grp_i,
    // stationary b jobs from the dispatcher, unit j mod 4
    input  logic                    [      Cfg.NumUnits-1:0] bjob_valid_i,
    output logic                    [      Cfg.NumUnits-1:0] bjob_ready_o,
    input  irz_pkg::irz_bjob_t                               bjob_i          [Cfg.NumUnits],
    // accumulator read, sum in and sum out
    output logic                    [      Cfg.NumUnits-1:0] acc_req_valid_o,
    input  logic                    [      Cfg.NumUnits-1:0] acc_req_ready_i,
    output irz_pkg::irz_blk_tag_t                            acc_req_tag_o   [Cfg.NumUnits],
    input  logic                    [irz_pkg::AccBlockW-1:0] acc_sum_i       [Cfg.NumUnits],
    output logic                    [      Cfg.NumUnits-1:0] acc_res_valid_o,
    output irz_pkg::irz_blk_sum_t                            acc_res_o       [Cfg.NumUnits],
    // sticky numeric flags of the command
    output logic                                             flag_invalid_o,
    output logic                                             flag_overflow_o,
    // units that accept a product or sit in an fp64 product this cycle
    output logic                    [      Cfg.NumUnits-1:0] unit_busy_o
);

  import irz_pkg::*;

  localparam int unsigned NumBufs = 2;
  localparam int unsigned SliceW = 64;
  localparam int unsigned NumSlices = RawBlockW / SliceW;
  localparam int unsigned CtxW = $bits(spmv_res_o[0].ctx);

  // reset stage and command boundary
  logic rst_n;
  logic cmd_start;
  // only the opcode and type are used here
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

  // command mode
  logic spmv_mode_q;
  irz_dtype_e dtype_q;

  always_ff @(posedge clk_i or negedge rst_n) begin
    if (!rst_n) begin
      spmv_mode_q <= 1'b0;
      dtype_q <= TypeFp32;
    end else if (cmd_start) begin
      spmv_mode_q <= (irz_opcode_e'(cmd.desc.opcode) == OpSpmv);
      dtype_q <= irz_dtype_e'(cmd.desc.dtype);
    end
  end

  // group operand buffers, the A blocks in column slices
  logic [Cfg.NumUnits-1:0] slot_buf;
  logic [Cfg.NumUnits-1:0][GroupSlotW-1:0] slot;
  logic [Cfg.NumUnits-1:0][RawBlockW-1:0] slot_a;
  logic [NumBufs-1:0][GroupSlots-1:0][3:0] grp_rmask_q;
  logic [NumBufs-1:0][GroupSlots-1:0][BlkRowTagW-1:0] grp_row_q;
  logic [NumBufs-1:0] grp_full_q;
  logic [NumBufs-1:0][Cfg.NumUnits-1:0] released_q;
  logic grp_fire;

  assign grp_ready_o = ~grp_full_q[grp_i.group_buf] & ~kill;
  assign grp_fire = grp_valid_i & grp_ready_o;

  always_ff @(posedge clk_i) begin
    if (grp_fire) begin
      grp_rmask_q[grp_i.group_buf][grp_i.slot] <= grp_i.rmask;
      grp_row_q[grp_i.group_buf][grp_i.slot]   <= grp_i.row;
    end
  end

  for (genvar s = 0; s < NumSlices; s++) begin : g_slice
    logic [Cfg.NumUnits-1:0][SliceW-1:0] read_data;

    irz_block_group_slice #(
        .Cfg(Cfg)
    ) u_slice (
        .clk_i       (clk_i),
        .write_i     (grp_fire),
        .write_buf_i (grp_i.group_buf),
        .write_slot_i(grp_i.slot),
        .write_data_i(grp_i.a[s*SliceW+:SliceW]),
        .read_buf_i  (slot_buf),
        .read_slot_i (slot),
        .read_data_o (read_data)
    );

    for (genvar u = 0; u < Cfg.NumUnits; u++) begin : g_read
      assign slot_a[u][s*SliceW+:SliceW] = read_data[u];
    end
  end

  // per-unit issue and units
  logic [Cfg.NumUnits-1:0] unit_valid, unit_ready, unit_res_valid, unit_idle, issue_idle;
  logic [Cfg.NumUnits-1:0] unit_invalid, unit_overflow;
  logic [Cfg.NumUnits-1:0] issue_valid, issue_fire, release_valid, release_buf;
  irz_blk_prod_t unit_prod[Cfg.NumUnits];
  irz_blk_prod_t issue_prod[Cfg.NumUnits];
  irz_blk_sum_t unit_res[Cfg.NumUnits];
  logic [AccBlockW-1:0] unit_sum[Cfg.NumUnits];

  for (genvar u = 0; u < Cfg.NumUnits; u++) begin : g_unit
    logic [NumBufs-1:0] usable;

    // a unit that has released a buffer waits for its reload before issuing from it again
    for (genvar b = 0; b < NumBufs; b++) begin : g_usable
      assign usable[b] = grp_full_q[b] & ~released_q[b][u];
    end

    irz_block_issue u_issue (
        .clk_i          (clk_i),
        .rst_ni         (rst_n),
        .flush_i        (kill),
        .job_valid_i    (bjob_valid_i[u] & ~spmv_mode_q),
        .job_ready_o    (bjob_ready_o[u]),
        .job_i          (bjob_i[u]),
        .group_full_i   (usable),
        .slot_buf_o     (slot_buf[u]),
        .slot_o         (slot[u]),
        .slot_a_i       (slot_a[u]),
        .slot_rmask_i   (grp_rmask_q[slot_buf[u]][slot[u]]),
        .slot_row_i     (grp_row_q[slot_buf[u]][slot[u]]),
        .prod_valid_o   (issue_valid[u]),
        .prod_ready_i   (issue_fire[u]),
        .prod_o         (issue_prod[u]),
        .release_valid_o(release_valid[u]),
        .release_buf_o  (release_buf[u]),
        .idle_o         (issue_idle[u])
    );

    // the accumulator closes the product handshake, its sum follows SumDelay cycles later
    assign acc_req_valid_o[u] = issue_valid[u] & unit_ready[u] & ~kill;
    assign acc_req_tag_o[u] = issue_prod[u].tag;
    assign issue_fire[u] = acc_req_valid_o[u] & acc_req_ready_i[u];

    // spmv form, x in the low elements of b
    assign spmv_ready_o[u] = spmv_mode_q & unit_ready[u] & ~kill;

    always_comb begin
      if (spmv_mode_q) begin
        unit_valid[u] = spmv_valid_i[u] & spmv_ready_o[u];
        unit_prod[u].a = spmv_prod_i[u].a;
        unit_prod[u].b = RawBlockW'(spmv_prod_i[u].x);
        unit_prod[u].kmask = spmv_prod_i[u].kmask;
        unit_prod[u].rmask = spmv_prod_i[u].rmask;
        unit_prod[u].cmask = 4'b0001;
        unit_prod[u].spmv = 1'b1;
        unit_prod[u].tag = irz_blk_tag_t'(spmv_prod_i[u].ctx);
        unit_sum[u] = AccBlockW'(spmv_sum_i[u]);
      end else begin
        unit_valid[u] = issue_fire[u];
        unit_prod[u]  = issue_prod[u];
        unit_sum[u]   = acc_sum_i[u];
      end
    end

    irz_block_unit u_unit (
        .clk_i          (clk_i),
        .rst_ni         (rst_n),
        .dtype_i        (dtype_q),
        .prod_valid_i   (unit_valid[u]),
        .prod_ready_o   (unit_ready[u]),
        .prod_i         (unit_prod[u]),
        .sum_i          (unit_sum[u]),
        .res_valid_o    (unit_res_valid[u]),
        .res_o          (unit_res[u]),
        .flag_invalid_o (unit_invalid[u]),
        .flag_overflow_o(unit_overflow[u]),
        .idle_o         (unit_idle[u])
    );

    // registered, so the busy count lags the unit by one cycle
    always_ff @(posedge clk_i or negedge rst_n) begin
      if (!rst_n) begin
        unit_busy_o[u] <= 1'b0;
      end else begin
        unit_busy_o[u] <= unit_valid[u] | ~unit_ready[u];
      end
    end

    assign spmv_res_valid_o[u] = unit_res_valid[u] & spmv_mode_q;
    assign spmv_res_o[u].sum = RawVecW'(unit_res[u].sum);
    assign spmv_res_o[u].ctx = unit_res[u].tag.col[CtxW-1:0];
    assign acc_res_valid_o[u] = unit_res_valid[u] & ~spmv_mode_q;
    assign acc_res_o[u] = unit_res[u];
  end

  // a group buffer frees once every unit has passed its group end
  logic [NumBufs-1:0][Cfg.NumUnits-1:0] released;

  always_comb begin
    released = released_q;
    for (int unsigned b = 0; b < NumBufs; b++) begin
      for (int unsigned u = 0; u < Cfg.NumUnits; u++) begin
        if (release_valid[u] && (release_buf[u] == 1'(b))) begin
          released[b][u] = 1'b1;
        end
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_n) begin
    if (!rst_n) begin
      grp_full_q <= '0;
      released_q <= '0;
    end else if (kill) begin
      grp_full_q <= '0;
      released_q <= '0;
    end else begin
      for (int unsigned b = 0; b < NumBufs; b++) begin
        if (&released[b]) begin
          grp_full_q[b] <= 1'b0;
          released_q[b] <= '0;
        end else begin
          released_q[b] <= released[b];
          if (grp_fire && grp_i.last && (grp_i.group_buf == 1'(b))) begin
            grp_full_q[b] <= 1'b1;
          end
        end
      end
    end
  end

  // sticky flags
  always_ff @(posedge clk_i or negedge rst_n) begin
    if (!rst_n) begin
      flag_invalid_o  <= 1'b0;
      flag_overflow_o <= 1'b0;
    end else if (cmd_start) begin
      flag_invalid_o  <= 1'b0;
      flag_overflow_o <= 1'b0;
    end else begin
      flag_invalid_o  <= flag_invalid_o | (|unit_invalid);
      flag_overflow_o <= flag_overflow_o | (|unit_overflow);
    end
  end

  assign idle_o = (&unit_idle) & (&issue_idle) & (grp_full_q == '0);

`ifndef SYNTHESIS
  // the held request is compared with a registered copy, not with $stable of a port array element
  for (genvar u = 0; u < Cfg.NumUnits; u++) begin : g_sva
    logic spmv_waiting_q;
    logic acc_waiting_q;
    irz_spmv_prod_t spmv_prod_q;
    irz_blk_tag_t acc_req_tag_q;

    always_ff @(posedge clk_i or negedge rst_n) begin
      if (!rst_n) begin
        spmv_waiting_q <= 1'b0;
        acc_waiting_q  <= 1'b0;
      end else begin
        spmv_waiting_q <= spmv_valid_i[u] & ~spmv_ready_o[u] & spmv_mode_q & ~kill;
        acc_waiting_q  <= acc_req_valid_o[u] & ~acc_req_ready_i[u] & ~kill;
      end
    end

    always_ff @(posedge clk_i) begin
      spmv_prod_q   <= spmv_prod_i[u];
      acc_req_tag_q <= acc_req_tag_o[u];
    end

    spmv_hold_a :
    assert property (@(posedge clk_i) disable iff (!rst_n || kill)
        spmv_waiting_q |-> spmv_valid_i[u] && spmv_prod_i[u] == spmv_prod_q);
    acc_req_hold_a :
    assert property (@(posedge clk_i) disable iff (!rst_n || kill)
        acc_waiting_q |-> acc_req_valid_o[u] && acc_req_tag_o[u] == acc_req_tag_q);
    spmv_only_in_spmv_a :
    assert property (@(posedge clk_i) disable iff (!rst_n) spmv_ready_o[u] |-> !issue_valid[u]);
  end

  grp_hold_a :
  assert property (@(posedge clk_i) disable iff (!rst_n || kill)
      grp_valid_i && !grp_ready_o |=> grp_valid_i && $stable(
      grp_i
  ));
  mode_stable_a :
  assert property (@(posedge clk_i) disable iff (!rst_n) cmd_start |-> idle_o);
`endif

endmodule
