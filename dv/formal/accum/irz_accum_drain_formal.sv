module irz_accum_drain_formal #(
    localparam int unsigned NumUnits = 2,
    localparam int unsigned CountW = 4
) (
    input logic                      clk_i,
    input logic                      rst_ni,
    input logic                      cmd_start_i,
    input logic                      kill_i,
    input logic                      wctl_valid_i,
    input logic                      wctl_finish_i,
    input logic                      wctl_half_i,
    input logic        [        2:0] wctl_rows_i,
    input logic        [        1:0] wctl_wlog_i,
    input logic                      wctl_last_panel_i,
    input logic        [ CountW-1:0] wctl_products_i,
    input logic        [NumUnits-1:0] req_valid_i,
    input logic        [NumUnits-1:0] req_half_i,
    input logic        [        2:0] req_row_i      [NumUnits],
    input logic        [        5:0] req_col_i      [NumUnits],
    input logic                      cblk_ready_i
);

  import irz_pkg::*;

  // two units and 128 slots per half, the smallest half with two slot groups for the drain
  function automatic irz_cfg_t formal_cfg();
    irz_cfg_t cfg;
    cfg = IrzTestCfg;
    cfg.NumUnits = NumUnits;
    cfg.AccumBanks = 2 * NumUnits;
    cfg.AccumBlocks = 256;
    return cfg;
  endfunction

  localparam irz_cfg_t Cfg = formal_cfg();
  localparam int unsigned HalfSlots = Cfg.AccumBlocks / 2;
  localparam int unsigned SlotW = $clog2(HalfSlots);
  localparam int unsigned Latency = Fp32MulStages + 4 * Fp32AddStages;
  localparam int unsigned TrackDepth = Fp64MulStages + 4 * Fp64AddStages + 3;

  typedef logic [CountW-1:0] count_t;

  irz_cmd_t                                 cmd;
  logic                                     idle;
  logic                                     wctl_ready;
  irz_gemm_wctl_t                           wctl;
  logic             [NumUnits-1:0]          req_ready;
  irz_blk_tag_t                             req_tag        [NumUnits];
  logic             [     AccBlockW-1:0]    sum            [NumUnits];
  logic             [NumUnits-1:0]          res_valid;
  irz_blk_sum_t                             res            [NumUnits];
  logic                                     cblk_valid;
  irz_gemm_cblk_t                           cblk;

  // fp32 spgemm over a large c, so every block is in range
  always_comb begin
    cmd = '0;
    cmd.desc.opcode = OpSpgemm;
    cmd.desc.dtype = TypeFp32;
    cmd.desc.m = 32'h0000_1000;
    cmd.desc.n = 32'h0000_1000;
    cmd.mb = BlkDimW'(32'h400);
    cmd.nb = BlkDimW'(32'h400);

    wctl = '0;
    wctl.finish = wctl_finish_i;
    wctl.win.half = wctl_half_i;
    wctl.win.rows = WinRowsW'(wctl_rows_i) + 1'b1;
    wctl.win.wlog = WinLogW'(wctl_wlog_i) + WinLogW'(1);
    wctl.win.last_panel = wctl_last_panel_i;
    wctl.win.first_panel = 1'b1;
    wctl.products = WinProductW'(wctl_products_i);
  end

  for (genvar u = 0; u < NumUnits; u++) begin : gen_tag
    assign req_tag[u] = '{
            half: req_half_i[u],
            row: BlkRowTagW'(req_row_i[u]),
            col: BlkColTagW'({req_col_i[u], 1'(u)})
        };
  end

  irz_accum #(
      .Cfg(Cfg)
  ) u_dut (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .cmd_start_i    (cmd_start_i),
      .cmd_i          (cmd),
      .kill_i         (kill_i),
      .idle_o         (idle),
      .wctl_valid_i   (wctl_valid_i),
      .wctl_ready_o   (wctl_ready),
      .wctl_i         (wctl),
      .acc_req_valid_i(req_valid_i),
      .acc_req_ready_o(req_ready),
      .acc_req_tag_i  (req_tag),
      .acc_sum_o      (sum),
      .acc_res_valid_i(res_valid),
      .acc_res_i      (res),
      .cblk_valid_o   (cblk_valid),
      .cblk_ready_i   (cblk_ready_i),
      .cblk_o         (cblk)
  );

  // the environment is made of other units, which see reset, start and kill as this unit does,
  // after its reset stage and boundary register
  logic rst_n;
  logic cmd_start;
  logic kill;

  assign rst_n = u_dut.rst_n;
  assign cmd_start = u_dut.cmd_start;
  assign kill = u_dut.kill;

  // block units as delay lines
  logic [NumUnits-1:0] fire;
  logic [Latency:1] stage_valid_q[NumUnits];
  irz_blk_tag_t stage_tag_q[NumUnits][Latency:1];

  for (genvar u = 0; u < NumUnits; u++) begin : gen_unit
    assign fire[u] = req_valid_i[u] && req_ready[u];
    assign res_valid[u] = stage_valid_q[u][Latency];
    assign res[u] = '{sum: '0, tag: stage_tag_q[u][Latency]};

    always_ff @(posedge clk_i or negedge rst_n) begin
      if (!rst_n) begin
        stage_valid_q[u] <= '0;
      end else begin
        stage_valid_q[u] <= {stage_valid_q[u][Latency-1:1], fire[u]};
      end
    end

    always_ff @(posedge clk_i) begin
      stage_tag_q[u][1] <= req_tag[u];
      for (int d = 2; d <= Latency; d++) begin
        stage_tag_q[u][d] <= stage_tag_q[u][d-1];
      end
    end
  end

  // dispatcher view of each half: window started and finished, products sent and returned
  logic wctl_fire;
  logic clear;
  logic drain_done;
  logic [1:0] started_q;
  logic [1:0] finished_q;
  count_t products_q[2];
  count_t sent_q[2];
  count_t returned_q[2];
  logic [5:0] flight[2];
  count_t sent_now[2];
  count_t returned_now[2];
  logic turn_q;

  assign wctl_fire = wctl_valid_i && wctl_ready;
  assign clear = cmd_start || kill;
  assign drain_done = u_dut.drain_done;

  always_comb begin
    for (int h = 0; h < 2; h++) begin
      flight[h] = '0;
      sent_now[h] = '0;
      returned_now[h] = '0;
      for (int u = 0; u < NumUnits; u++) begin
        if (fire[u] && (req_tag[u].half == 1'(h))) begin
          sent_now[h] = sent_now[h] + 1'b1;
        end
        if (res_valid[u] && (res[u].tag.half == 1'(h))) begin
          returned_now[h] = returned_now[h] + 1'b1;
        end
        for (int d = 1; d <= Latency; d++) begin
          if (stage_valid_q[u][d] && (stage_tag_q[u][d].half == 1'(h))) begin
            flight[h] = flight[h] + 1'b1;
          end
        end
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_n) begin
    if (!rst_n) begin
      started_q <= '0;
      finished_q <= '0;
      turn_q <= 1'b0;
      for (int h = 0; h < 2; h++) begin
        products_q[h] <= '0;
        sent_q[h] <= '0;
        returned_q[h] <= '0;
      end
    end else if (clear) begin
      started_q <= '0;
      finished_q <= '0;
      turn_q <= 1'b0;
      for (int h = 0; h < 2; h++) begin
        sent_q[h] <= sent_q[h] + sent_now[h];
        returned_q[h] <= returned_q[h] + returned_now[h];
      end
    end else begin
      for (int h = 0; h < 2; h++) begin
        sent_q[h] <= sent_q[h] + sent_now[h];
        returned_q[h] <= returned_q[h] + returned_now[h];
        if (wctl_fire && (wctl_half_i == 1'(h))) begin
          if (wctl_finish_i) begin
            finished_q[h] <= 1'b1;
            products_q[h] <= wctl_products_i;
          end else begin
            started_q[h] <= 1'b1;
            finished_q[h] <= 1'b0;
            sent_q[h] <= '0;
            returned_q[h] <= '0;
          end
        end
        if (drain_done && (u_dut.drain_half_q == 1'(h))) begin
          started_q[h] <= 1'b0;
          finished_q[h] <= 1'b0;
        end
      end
      if (wctl_fire && !wctl_finish_i) begin
        turn_q <= !turn_q;
      end
    end
  end

`ifdef FORMAL
  logic first_q = 1'b1;
  logic kill_q;
  logic wctl_wait_q;
  logic [3+2+1+1+1+CountW-1:0] wctl_held_q;
  logic [NumUnits-1:0] req_wait_q;
  logic [9:0] req_held_q[NumUnits];
  logic cmd_seen_q;

  always_ff @(posedge clk_i) begin
    first_q <= 1'b0;
    wctl_held_q <= {wctl_finish_i, wctl_half_i, wctl_rows_i, wctl_wlog_i, wctl_last_panel_i,
                    wctl_products_i};
    for (int u = 0; u < NumUnits; u++) begin
      req_held_q[u] <= {req_half_i[u], req_row_i[u], req_col_i[u]};
    end
  end

  always_ff @(posedge clk_i or negedge rst_n) begin
    if (!rst_n) begin
      kill_q <= 1'b0;
      wctl_wait_q <= 1'b0;
      req_wait_q <= '0;
      cmd_seen_q <= 1'b0;
    end else begin
      kill_q <= kill;
      wctl_wait_q <= wctl_valid_i && !wctl_ready && !kill;
      req_wait_q <= req_valid_i & ~req_ready & {NumUnits{!kill}};
      cmd_seen_q <= cmd_seen_q || cmd_start;
    end
  end

  always_comb begin
    if (first_q) begin
      assume (!rst_ni);
    end
    if (rst_n && !first_q) begin
      if (kill_q && !kill) begin
        assume (idle);
      end
      if (cmd_start) begin
        assume (idle && !kill);
      end
      if (wctl_wait_q && !kill) begin
        assume (wctl_valid_i && (wctl_held_q == {wctl_finish_i, wctl_half_i, wctl_rows_i,
                wctl_wlog_i, wctl_last_panel_i, wctl_products_i}));
      end
      for (int u = 0; u < NumUnits; u++) begin
        if (req_wait_q[u] && !kill) begin
          assume (req_valid_i[u] && (req_held_q[u] == {req_half_i[u], req_row_i[u], req_col_i[u]}));
        end
      end
    end
    if (rst_n) begin
      // windows alternate halves from half 0, a finish closes a started window with at least the
      // products already sent, and the rows fit the panel
      if (wctl_valid_i) begin
        assume (cmd_seen_q);
        if (wctl_finish_i) begin
          assume (started_q[wctl_half_i] && !finished_q[wctl_half_i]);
          assume (wctl_products_i >= sent_q[wctl_half_i] + sent_now[wctl_half_i]);
        end else begin
          assume (wctl_half_i == turn_q);
          assume ({1'b0, wctl_rows_i} < (4'd2 << wctl_wlog_i));
        end
      end

      // a product belongs to a started window and, once the window is finished, only up to its
      // product count
      for (int u = 0; u < NumUnits; u++) begin
        if (req_valid_i[u]) begin
          assume (started_q[req_half_i[u]]);
          assume (!finished_q[req_half_i[u]] ||
                  (sent_q[req_half_i[u]] < products_q[req_half_i[u]]));
          assume (sent_q[req_half_i[u]] < count_t'(12));
          assume (req_row_i[u] <= u_dut.win_q[req_half_i[u]].rows - 1'b1);
          assume ({req_col_i[u], 1'(u)} < (7'd1 << (SlotW - u_dut.win_q[req_half_i[u]].wlog)));
        end
        if (req_valid_i[u] && (req_half_i[u] == req_half_i[1-u]) && req_valid_i[1-u]) begin
          assume (!finished_q[req_half_i[u]] ||
                  (sent_q[req_half_i[u]] + 2'd2 <= products_q[req_half_i[u]]));
        end
      end
    end
  end

  always_comb begin
    if (rst_n && !first_q) begin
      // a drain reads a half only when no product of it is in flight
      if (u_dut.drain_rd_valid) begin
        assert (flight[u_dut.drain_half_q] == '0);
      end

      // invariants that carry the induction
      if (cmd_start) begin
        assert (u_dut.cmd == cmd);
      end
      assert (u_dut.draining_q == u_dut.u_drain.active_q);
      assert (!u_dut.u_drain.dense_q && !u_dut.spmm_q && !u_dut.fp64_q);
      if (!u_dut.u_drain.active_q) begin
        assert (u_dut.u_drain.cur_word_q == '0 && !u_dut.u_drain.buf_valid_q);
      end
      if (u_dut.draining_q) begin
        assert (u_dut.complete_q[u_dut.drain_half_q]);
      end
      for (int h = 0; h < 2; h++) begin
        assert (u_dut.open_q[h] == started_q[h]);
        assert (u_dut.finish_q[h] == finished_q[h]);
        assert (!finished_q[h] || started_q[h]);
        assert (flight[h] == 6'(sent_q[h] - returned_q[h]));
        assert (returned_q[h] <= sent_q[h]);
        if (finished_q[h]) begin
          assert (u_dut.products_q[h] == WinProductW'(products_q[h]));
          assert (sent_q[h] <= products_q[h]);
        end
        if (started_q[h]) begin
          assert (WinProductW'(returned_q[h]) == u_dut.returned_q[h] +
                  WinProductW'(u_dut.arrived_q[h]));
          assert (u_dut.win_q[h].rows != '0);
        end else if (!kill) begin
          assert (flight[h] == '0 && u_dut.returned_q[h] == '0 && u_dut.arrived_q[h] == '0);
        end
        if (u_dut.complete_q[h]) begin
          assert (started_q[h]);
          assert (finished_q[h]);
          assert (sent_q[h] == products_q[h]);
          assert (returned_q[h] == products_q[h]);
        end
      end
    end
  end

  // each tracker holds exactly the products in its block unit
  for (genvar u = 0; u < NumUnits; u++) begin : gen_track_check
    always_comb begin
      if (rst_n && !first_q) begin
        for (int d = 1; d <= Latency; d++) begin
          assert (u_dut.g_unit[u].u_unit.track_valid_q[d] == stage_valid_q[u][d]);
          if (stage_valid_q[u][d]) begin
            assert (u_dut.g_unit[u].u_unit.track_tag_q[d] == stage_tag_q[u][d]);
          end
        end
        for (int d = Latency + 1; d <= TrackDepth; d++) begin
          assert (!u_dut.g_unit[u].u_unit.track_valid_q[d]);
        end
      end
    end
  end
`endif

endmodule
