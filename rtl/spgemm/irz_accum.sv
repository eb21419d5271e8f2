module irz_accum #(
    parameter irz_pkg::irz_cfg_t Cfg = irz_pkg::IrzDefaultCfg
) (
    input  logic                                             clk_i,
    input  logic                                             rst_ni,
    input  logic                                             cmd_start_i,
    input  irz_pkg::irz_cmd_t                                cmd_i,
    input  logic                                             kill_i,
    output logic                                             idle_o,
    // window control from the dispatcher
    input  logic                                             wctl_valid_i,
    output logic                                             wctl_ready_o,
    input  irz_pkg::irz_gemm_wctl_t                          wctl_i,
    // block array
    input  logic                    [      Cfg.NumUnits-1:0] acc_req_valid_i,
    output logic                    [      Cfg.NumUnits-1:0] acc_req_ready_o,
    input  irz_pkg::irz_blk_tag_t                            acc_req_tag_i  [Cfg.NumUnits],
    output logic                    [irz_pkg::AccBlockW-1:0] acc_sum_o      [Cfg.NumUnits],
    input  logic                    [      Cfg.NumUnits-1:0] acc_res_valid_i,
    input  irz_pkg::irz_blk_sum_t                            acc_res_i      [Cfg.NumUnits],
    // drained C blocks and row ends
    output logic                                             cblk_valid_o,
    input  logic                                             cblk_ready_i,
    output irz_pkg::irz_gemm_cblk_t                          cblk_o
);

  import irz_pkg::*;

  localparam int unsigned NumUnits = Cfg.NumUnits;
  localparam int unsigned NumBanks = Cfg.AccumBanks;
  localparam int unsigned HalfSlots = Cfg.AccumBlocks / 2;
  localparam int unsigned SlotW = $clog2(HalfSlots);
  localparam int unsigned BankW = $clog2(NumBanks);
  localparam int unsigned WordW = SlotW - BankW - 1;
  localparam int unsigned Words = 2 ** WordW;
  localparam int unsigned LogW = $clog2(SlotW + 1);
  localparam int unsigned LineW = AccBlockW / 2;
  localparam int unsigned GroupBits = (HalfSlots < 64) ? HalfSlots : 64;
  localparam int unsigned NumGroups = HalfSlots / GroupBits;
  localparam int unsigned ArrivedW = $clog2(NumUnits + 1);

  if (NumBanks != 2 * NumUnits) begin : gen_bank_check
    $error("irz_accum: each unit owns exactly two banks");
  end

  // reset stage and command boundary
  logic rst_n;
  logic cmd_start;
  // only the opcode, type and dimensions are used here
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
  logic fp64_q;
  logic int8_q;
  logic symbolic_q;
  logic spmm_q;
  logic [BlkDimW-1:0] last_row_q;
  logic [BlkDimW-1:0] last_col_q;
  logic [3:0] row_tail_q;
  logic [3:0] col_tail_q;
  logic clear;

  assign clear = cmd_start | kill;

  function automatic logic [3:0] tail_mask(logic [1:0] rest);
    return (rest == 2'd0) ? 4'hF : 4'((5'd1 << rest) - 5'd1);
  endfunction

  // an fp64 command keeps its sum path timing whatever the opcode, as the block array does
  always_ff @(posedge clk_i or negedge rst_n) begin
    if (!rst_n) begin
      fp64_q <= 1'b0;
      int8_q <= 1'b0;
      symbolic_q <= 1'b0;
      spmm_q <= 1'b0;
    end else if (cmd_start) begin
      fp64_q <= (irz_dtype_e'(cmd.desc.dtype) == TypeFp64);
      int8_q <= (irz_dtype_e'(cmd.desc.dtype) == TypeInt8);
      symbolic_q <= (irz_opcode_e'(cmd.desc.opcode) == OpSymbolic);
      spmm_q <= (irz_opcode_e'(cmd.desc.opcode) == OpSpmm);
    end
  end

  always_ff @(posedge clk_i) begin
    if (cmd_start) begin
      last_row_q <= cmd.mb - 1'b1;
      last_col_q <= cmd.nb - 1'b1;
      row_tail_q <= tail_mask(cmd.desc.m[1:0]);
      col_tail_q <= tail_mask(cmd.desc.n[1:0]);
    end
  end

  // window halves
  logic [1:0] open_q;
  logic [1:0] finish_q;
  logic [1:0] complete_q;
  logic [1:0][WinProductW-1:0] products_q;
  logic [1:0][WinProductW-1:0] returned_q;
  logic [1:0][ArrivedW-1:0] arrived_q;
  irz_gemm_win_t win_q[2];
  logic [LogW-1:0] plog[2];
  logic wctl_fire;
  logic drain_start;
  logic drain_done;
  logic draining_q;
  logic drain_half_q;
  logic drain_turn_q;

  for (genvar h = 0; h < 2; h++) begin : g_plog
    assign plog[h] = LogW'(SlotW) - LogW'(fp64_q) - LogW'(win_q[h].wlog);
  end

  // out of reset before any window is taken
  logic running_q;

  always_ff @(posedge clk_i or negedge rst_n) begin
    if (!rst_n) begin
      running_q <= 1'b0;
    end else begin
      running_q <= 1'b1;
    end
  end

  // a window start in the cycle that clears the halves would be lost, so it waits
  assign wctl_ready_o = running_q & ~clear & (wctl_i.finish | ~open_q[wctl_i.win.half]);
  assign wctl_fire = wctl_valid_i & wctl_ready_o;

  // results per half, counted a cycle late
  logic [1:0][ArrivedW-1:0] arrived;

  always_comb begin
    arrived = '0;
    for (int unsigned u = 0; u < NumUnits; u++) begin
      if (acc_res_valid_i[u]) begin
        arrived[acc_res_i[u].tag.half] = arrived[acc_res_i[u].tag.half] + 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_n) begin
    if (!rst_n) begin
      open_q <= '0;
      finish_q <= '0;
      complete_q <= '0;
      returned_q <= '0;
      arrived_q <= '0;
      products_q <= '0;
    end else if (clear) begin
      open_q <= '0;
      finish_q <= '0;
      complete_q <= '0;
      returned_q <= '0;
      arrived_q <= '0;
    end else begin
      arrived_q <= arrived;
      for (int unsigned h = 0; h < 2; h++) begin
        returned_q[h] <= returned_q[h] + WinProductW'(arrived_q[h]);
        complete_q[h] <= open_q[h] & finish_q[h] & (returned_q[h] == products_q[h]);
        if (wctl_fire && wctl_i.win.half == 1'(h)) begin
          if (wctl_i.finish) begin
            finish_q[h]   <= 1'b1;
            products_q[h] <= wctl_i.products;
          end else begin
            open_q[h] <= 1'b1;
          end
        end
        if (drain_done && drain_half_q == 1'(h)) begin
          open_q[h] <= 1'b0;
          finish_q[h] <= 1'b0;
          complete_q[h] <= 1'b0;
          returned_q[h] <= '0;
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (wctl_fire && !wctl_i.finish) begin
      win_q[wctl_i.win.half] <= wctl_i.win;
    end
  end

  // drains run one at a time in window order, and windows alternate halves from half 0
  assign drain_start = ~draining_q & open_q[drain_turn_q] & complete_q[drain_turn_q] & ~clear;

  always_ff @(posedge clk_i or negedge rst_n) begin
    if (!rst_n) begin
      draining_q   <= 1'b0;
      drain_half_q <= 1'b0;
      drain_turn_q <= 1'b0;
    end else if (clear) begin
      draining_q   <= 1'b0;
      drain_half_q <= 1'b0;
      drain_turn_q <= 1'b0;
    end else if (drain_start) begin
      draining_q   <= 1'b1;
      drain_half_q <= drain_turn_q;
    end else if (drain_done) begin
      draining_q   <= 1'b0;
      drain_turn_q <= ~drain_turn_q;
    end
  end

  // written slots, flash-cleared per half
  logic [1:0][HalfSlots-1:0] written_q;
  logic [1:0][NumGroups-1:0] summary_q;
  logic [NumUnits-1:0] look_valid;
  logic [NumUnits-1:0] look_half;
  logic [SlotW-BankW:0] look_index[NumUnits];
  logic [SlotW-1:0] look_slot[NumUnits];
  logic [NumUnits-1:0] look_written;

  // a unit only ever touches its own quarter of the slots
  for (genvar u = 0; u < NumUnits; u++) begin : g_look
    assign look_slot[u] = {look_index[u], (BankW - 1)'(u)};
    assign look_written[u] = written_q[look_half[u]][look_slot[u]];
  end

  always_ff @(posedge clk_i or negedge rst_n) begin
    if (!rst_n) begin
      written_q <= '0;
    end else if (clear) begin
      written_q <= '0;
    end else begin
      for (int unsigned u = 0; u < NumUnits; u++) begin
        if (look_valid[u]) begin
          written_q[look_half[u]][look_slot[u]] <= 1'b1;
        end
      end
      if (drain_done) begin
        written_q[drain_half_q] <= '0;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_n) begin
    if (!rst_n) begin
      summary_q <= '0;
    end else begin
      for (int unsigned h = 0; h < 2; h++) begin
        for (int unsigned g = 0; g < NumGroups; g++) begin
          summary_q[h][g] <= |written_q[h][g*GroupBits+:GroupBits];
        end
      end
    end
  end

  // rams, [half][bank][sub]
  logic [1:0][NumBanks-1:0][1:0][LineW-1:0] ram_rdata;
  logic [NumUnits-1:0] unit_rd_valid;
  logic [NumUnits-1:0] unit_rd_half;
  logic [NumUnits-1:0] unit_rd_bank_hi;
  logic [NumUnits-1:0] unit_rd_sub;
  logic [WordW-1:0] unit_rd_word[NumUnits];
  logic [NumUnits-1:0] unit_wr_valid;
  logic [NumUnits-1:0] unit_wr_half;
  logic [NumUnits-1:0] unit_wr_bank_hi;
  logic [NumUnits-1:0] unit_wr_sub;
  logic [WordW-1:0] unit_wr_word[NumUnits];
  logic drain_rd_valid;
  logic [SlotW-1:0] drain_rd_slot;
  logic [BankW-1:0] drain_rd_bank;
  logic drain_rd_sub;
  logic [WordW-1:0] drain_rd_word;

  assign drain_rd_bank = drain_rd_slot[BankW-1:0];
  assign drain_rd_sub  = fp64_q ? 1'b0 : drain_rd_slot[BankW];
  assign drain_rd_word = fp64_q ? drain_rd_slot[BankW+:WordW] : drain_rd_slot[BankW+1+:WordW];

  logic [AccBlockW-1:0] result_block[NumUnits];

  for (genvar u = 0; u < NumUnits; u++) begin : g_result
    assign result_block[u] = acc_res_i[u].sum;
  end

  for (genvar h = 0; h < 2; h++) begin : g_half
    for (genvar b = 0; b < NumBanks; b++) begin : g_bank
      for (genvar s = 0; s < 2; s++) begin : g_sub
        localparam int unsigned Owner = b % NumUnits;
        localparam logic BankHi = 1'(b / NumUnits);

        logic unit_re;
        logic drain_re;
        logic re;
        logic we;
        logic [WordW-1:0] raddr;
        logic [WordW-1:0] waddr;

        assign unit_re = unit_rd_valid[Owner] & (unit_rd_half[Owner] == 1'(h)) &
            (unit_rd_bank_hi[Owner] == BankHi) & (fp64_q | (unit_rd_sub[Owner] == 1'(s)));
        assign drain_re = drain_rd_valid & (drain_half_q == 1'(h)) &
            (drain_rd_bank == BankW'(b)) & (fp64_q | (drain_rd_sub == 1'(s)));
        assign re = unit_re | drain_re;
        assign raddr = drain_re ? drain_rd_word : unit_rd_word[Owner];
        assign we = unit_wr_valid[Owner] & (unit_wr_half[Owner] == 1'(h)) &
            (unit_wr_bank_hi[Owner] == BankHi) & (fp64_q | (unit_wr_sub[Owner] == 1'(s)));

        // the write address is gated with this ram's enable, so each copy drives the macros of one
        // ram and not those of all eight rams of the unit
        assign waddr = we ? unit_wr_word[Owner] : '0;

        irz_ram_1r1w #(
            .Width(LineW),
            .Depth(Words)
        ) u_ram (
            .clk_i(clk_i),
            .we_i(we),
            .waddr_i(waddr),
            .wdata_i(fp64_q ? result_block[Owner][s*LineW+:LineW] : result_block[Owner][LineW-1:0]),
            .re_i(re),
            .raddr_i(raddr),
            .rdata_o(ram_rdata[h][b][s])
        );

`ifndef SYNTHESIS
        // the drain and the compute side never share a half
        ram_read_port_free_a :
        assert property (@(posedge clk_i) disable iff (!rst_n) !(unit_re && drain_re));
`endif
      end
    end
  end

  // units
  logic [NumUnits-1:0] unit_busy;
  logic [AccBlockW-1:0] unit_drain_block[NumUnits];
  logic [1:0] accepting;
  logic [BankW-1:0] drain_bank_q;
  logic drain_sub_q;

  for (genvar h = 0; h < 2; h++) begin : g_accepting
    assign accepting[h] = open_q[h] & ~(draining_q & (drain_half_q == 1'(h)));
  end

  for (genvar u = 0; u < NumUnits; u++) begin : g_unit
    logic [7:0][LineW-1:0] unit_rdata;

    for (genvar h = 0; h < 2; h++) begin : g_rdata_half
      for (genvar hi = 0; hi < 2; hi++) begin : g_rdata_hi
        for (genvar s = 0; s < 2; s++) begin : g_rdata_sub
          assign unit_rdata[4*h+2*hi+s] = ram_rdata[h][hi*NumUnits+u][s];
        end
      end
    end

    irz_accum_unit #(
        .Cfg(Cfg)
    ) u_unit (
        .clk_i          (clk_i),
        .rst_ni         (rst_n),
        .unit_i         ((BankW - 1)'(u)),
        .kill_i         (kill),
        .fp64_i         (fp64_q),
        .open_i         (accepting),
        .plog_i         (plog),
        .req_valid_i    (acc_req_valid_i[u]),
        .req_ready_o    (acc_req_ready_o[u]),
        .req_tag_i      (acc_req_tag_i[u]),
        .sum_o          (acc_sum_o[u]),
        .rd_valid_o     (unit_rd_valid[u]),
        .rd_half_o      (unit_rd_half[u]),
        .rd_bank_hi_o   (unit_rd_bank_hi[u]),
        .rd_sub_o       (unit_rd_sub[u]),
        .rd_word_o      (unit_rd_word[u]),
        .rd_data_i      (unit_rdata),
        .look_valid_o   (look_valid[u]),
        .look_half_o    (look_half[u]),
        .look_index_o   (look_index[u]),
        .look_written_i (look_written[u]),
        .res_valid_i    (acc_res_valid_i[u]),
        .res_i          (acc_res_i[u]),
        .wr_valid_o     (unit_wr_valid[u]),
        .wr_half_o      (unit_wr_half[u]),
        .wr_bank_hi_o   (unit_wr_bank_hi[u]),
        .wr_sub_o       (unit_wr_sub[u]),
        .wr_word_o      (unit_wr_word[u]),
        .drain_half_i   (drain_half_q),
        .drain_bank_hi_i(drain_bank_q[BankW-1]),
        .drain_sub_i    (drain_sub_q),
        .drain_block_o  (unit_drain_block[u]),
        .busy_o         (unit_busy[u])
    );
  end

  // drain read data, one cycle after the read
  logic [AccBlockW-1:0] drain_block;

  always_ff @(posedge clk_i) begin
    if (drain_rd_valid) begin
      drain_bank_q <= drain_rd_bank;
      drain_sub_q  <= drain_rd_sub;
    end
  end

  assign drain_block = unit_drain_block[drain_bank_q[BankW-2:0]];

  logic drain_busy;

  irz_accum_drain #(
      .Cfg(Cfg)
  ) u_drain (
      .clk_i       (clk_i),
      .rst_ni      (rst_n),
      .flush_i     (clear),
      .fp64_i      (fp64_q),
      .int8_i      (int8_q),
      .symbolic_i  (symbolic_q),
      .spmm_i      (spmm_q),
      .last_row_i  (last_row_q),
      .last_col_i  (last_col_q),
      .row_tail_i  (row_tail_q),
      .col_tail_i  (col_tail_q),
      .start_i     (drain_start),
      .win_i       (win_q[drain_turn_q]),
      .plog_i      (plog[drain_half_q]),
      .written_i   (written_q[drain_half_q]),
      .summary_i   (summary_q[drain_half_q]),
      .done_o      (drain_done),
      .busy_o      (drain_busy),
      .rd_valid_o  (drain_rd_valid),
      .rd_slot_o   (drain_rd_slot),
      .rd_block_i  (drain_block),
      .cblk_valid_o(cblk_valid_o),
      .cblk_ready_i(cblk_ready_i),
      .cblk_o      (cblk_o)
  );

  assign idle_o = ~|unit_busy & ~drain_busy & ~|open_q & ~draining_q;

`ifndef SYNTHESIS
  irz_accum_check #(
      .Cfg(Cfg)
  ) u_check (
      .clk_i          (clk_i),
      .rst_ni         (rst_n),
      .clear_i        (clear),
      .kill_i         (kill),
      .fp64_i         (fp64_q),
      .plog_i         (plog),
      .acc_req_valid_i(acc_req_valid_i),
      .acc_req_ready_i(acc_req_ready_o),
      .acc_req_tag_i  (acc_req_tag_i),
      .acc_sum_i      (acc_sum_o),
      .acc_res_valid_i(acc_res_valid_i),
      .acc_res_i      (acc_res_i),
      .unit_rd_valid_i(unit_rd_valid),
      .unit_rd_half_i (unit_rd_half),
      .unit_rd_bank_i (unit_rd_bank_hi),
      .unit_rd_sub_i  (unit_rd_sub),
      .unit_rd_word_i (unit_rd_word),
      .drain_done_i   (drain_done),
      .drain_half_i   (drain_half_q)
  );

  logic wctl_waiting_q;
  irz_gemm_wctl_t wctl_q;

  always_ff @(posedge clk_i or negedge rst_n) begin
    if (!rst_n) begin
      wctl_waiting_q <= 1'b0;
    end else begin
      wctl_waiting_q <= wctl_valid_i & ~wctl_ready_o & ~kill;
    end
  end

  always_ff @(posedge clk_i) begin
    wctl_q <= wctl_i;
  end

  logic start_turn_q;

  always_ff @(posedge clk_i or negedge rst_n) begin
    if (!rst_n) begin
      start_turn_q <= 1'b0;
    end else if (clear) begin
      start_turn_q <= 1'b0;
    end else if (wctl_fire && !wctl_i.finish) begin
      start_turn_q <= ~start_turn_q;
    end
  end

  wctl_hold_a :
  assert property (@(posedge clk_i) disable iff (!rst_n || kill)
      wctl_waiting_q |-> wctl_valid_i && wctl_i == wctl_q);
  finish_of_open_half_a :
  assert property (@(posedge clk_i) disable iff (!rst_n)
      wctl_fire && wctl_i.finish |-> open_q[wctl_i.win.half] && !finish_q[wctl_i.win.half]);
  window_fits_half_a :
  assert property (@(posedge clk_i) disable iff (!rst_n)
      wctl_fire && !wctl_i.finish |->
      wctl_i.win.rows != '0 && 32'(wctl_i.win.rows) <= (32'd1 << wctl_i.win.wlog));
  for (genvar h = 0; h < 2; h++) begin : g_half_sva
    returned_bound_a :
    assert property (@(posedge clk_i) disable iff (!rst_n)
        finish_q[h] |-> returned_q[h] <= products_q[h]);
  end

  // the tag names only the half, so a product of the next window must wait for its start
  for (genvar u = 0; u < NumUnits; u++) begin : g_unit_sva
    logic req_waiting_q;
    irz_blk_tag_t req_tag_q;

    always_ff @(posedge clk_i or negedge rst_n) begin
      if (!rst_n) begin
        req_waiting_q <= 1'b0;
      end else begin
        req_waiting_q <= acc_req_valid_i[u] & ~acc_req_ready_o[u] & ~kill;
      end
    end

    always_ff @(posedge clk_i) begin
      req_tag_q <= acc_req_tag_i[u];
    end

    acc_req_hold_a :
    assert property (@(posedge clk_i) disable iff (!rst_n || kill)
        req_waiting_q |-> acc_req_valid_i[u] && acc_req_tag_i[u] == req_tag_q);
    no_product_of_next_window_a :
    assert property (@(posedge clk_i) disable iff (!rst_n || kill)
        acc_req_valid_i[u] |-> open_q[acc_req_tag_i[u].half] &&
        !complete_q[acc_req_tag_i[u].half] &&
        !(draining_q && drain_half_q == acc_req_tag_i[u].half));
  end

  windows_alternate_a :
  assert property (@(posedge clk_i) disable iff (!rst_n)
      wctl_fire && !wctl_i.finish |-> wctl_i.win.half == start_turn_q);
  start_when_idle_a :
  assert property (@(posedge clk_i) disable iff (!rst_n) cmd_start |-> idle_o);

  // products without a result per half, so that a drain never reads a half that still owes one
  logic [1:0][7:0] flight_q;

  always_ff @(posedge clk_i or negedge rst_n) begin
    if (!rst_n) begin
      flight_q <= '0;
    end else begin
      for (int unsigned h = 0; h < 2; h++) begin
        logic [7:0] fired;
        fired = '0;
        for (int unsigned u = 0; u < NumUnits; u++) begin
          if (acc_req_valid_i[u] && acc_req_ready_o[u] && acc_req_tag_i[u].half == 1'(h)) begin
            fired = fired + 1'b1;
          end
        end
        flight_q[h] <= flight_q[h] + fired - 8'(arrived[h]);
      end
    end
  end

  drain_reads_settled_half_a :
  assert property (@(posedge clk_i) disable iff (!rst_n)
      drain_rd_valid |-> flight_q[drain_half_q] == '0);
`endif

endmodule
