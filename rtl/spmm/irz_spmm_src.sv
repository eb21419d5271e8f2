module irz_spmm_src #(
    parameter irz_pkg::irz_cfg_t Cfg = irz_pkg::IrzDefaultCfg
) (
    input  logic                        clk_i,
    input  logic                        rst_ni,
    input  logic                        cmd_start_i,
    input  irz_pkg::irz_cmd_t           cmd_i,
    input  logic                        kill_i,
    output logic                        idle_o,
    input  logic                        row_valid_i,
    output logic                        row_ready_o,
    input  irz_pkg::irz_spmv_row_t      row_i,
    output logic                        idx_req_valid_o,
    input  logic                        idx_req_ready_i,
    output irz_pkg::irz_spmv_idx_req_t  idx_req_o,
    input  logic                        idx_valid_i,
    output logic                        idx_ready_o,
    input  irz_pkg::irz_spmv_idx_beat_t idx_i,
    output logic                        aload_valid_o,
    input  logic                        aload_ready_i,
    output irz_pkg::irz_gemm_aload_t    aload_o,
    output logic                        feed_valid_o,
    input  logic                        feed_ready_i,
    output irz_pkg::irz_gemm_feed_t     feed_o,
    output logic                        breq_valid_o,
    input  logic                        breq_ready_i,
    output irz_pkg::irz_spmm_breq_t     breq_o
);

  import irz_pkg::*;

  localparam int unsigned FeedRowDepth = 2;
  localparam int unsigned AloadDepth = 2;

  typedef enum logic [1:0] {
    StepStart  = 2'd0,
    StepMember = 2'd1,
    StepEnd    = 2'd2
  } step_e;

  // reset stage and command boundary register
  logic     rst_n;
  logic     cmd_start;
  // only the opcode, type, dimensions and A column index base are used here
  /* verilator lint_off UNUSEDSIGNAL */
  irz_cmd_t cmd;
  /* verilator lint_on UNUSEDSIGNAL */
  logic     kill;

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
  logic               flush;
  logic               spmm_start;
  logic               active_q;
  logic [BlkDimW-1:0] panel_q;
  logic [BlkDimW-1:0] nb_q;
  logic [BlkDimW-1:0] kb_last_q;
  logic [BlkDimW-1:0] row_last_q;
  logic [        3:0] kmask_edge_q;

  assign flush = kill || cmd_start;
  assign spmm_start = cmd_start && (cmd.desc.opcode == OpSpmm);

  always_ff @(posedge clk_i) begin
    if (spmm_start) begin
      panel_q <= BlkDimW'(acc_half_blocks(Cfg, cmd.desc.dtype == TypeFp64));
      nb_q <= cmd.nb;
      kb_last_q <= cmd.kb - 1'b1;
      row_last_q <= cmd.mb - 1'b1;
      kmask_edge_q <= (cmd.desc.k[1:0] == 2'd0) ? 4'hF : ((4'd1 << cmd.desc.k[1:0]) - 4'd1);
    end
  end

  // row input, copied to the window side and, with blocks, to the index side
  logic row_fire;
  logic feed_row_room;
  logic idx_row_room;

  assign row_ready_o = active_q && feed_row_room && idx_row_room && !flush;
  assign row_fire = row_valid_i && row_ready_o;

  always_ff @(posedge clk_i or negedge rst_n) begin
    if (!rst_n) begin
      active_q <= 1'b0;
    end else if (flush) begin
      active_q <= spmm_start;
    end else if (row_fire && (row_i.row == row_last_q)) begin
      active_q <= 1'b0;
    end
  end

  logic                                       win_row_valid;
  logic                                       win_row_pop;
  irz_spmv_row_t                              win_row;
  /* verilator lint_off UNUSEDSIGNAL */
  logic          [$clog2(FeedRowDepth+1)-1:0] win_row_count;
  /* verilator lint_on UNUSEDSIGNAL */

  irz_fifo #(
      .T    (irz_spmv_row_t),
      .Depth(FeedRowDepth)
  ) u_win_rows (
      .clk_i      (clk_i),
      .rst_ni     (rst_n),
      .flush_i    (flush),
      .in_valid_i (row_fire),
      .in_ready_o (feed_row_room),
      .in_data_i  (row_i),
      .out_valid_o(win_row_valid),
      .out_ready_i(win_row_pop),
      .out_data_o (win_row),
      .count_o    (win_row_count)
  );

  // index requests and b requests
  logic breq_busy;

  irz_spmm_src_breq #(
      .Cfg(Cfg)
  ) u_breq (
      .clk_i          (clk_i),
      .rst_ni         (rst_n),
      .flush_i        (flush),
      .colidx_base_i  (cmd.desc.a_colidx),
      .panel_i        (panel_q),
      .nb_i           (nb_q),
      .kb_last_i      (kb_last_q),
      .kmask_edge_i   (kmask_edge_q),
      .busy_o         (breq_busy),
      .row_valid_i    (row_fire && (row_i.count != '0)),
      .row_ready_o    (idx_row_room),
      .row_i          (row_i),
      .idx_req_valid_o(idx_req_valid_o),
      .idx_req_ready_i(idx_req_ready_i),
      .idx_req_o      (idx_req_o),
      .idx_valid_i    (idx_valid_i),
      .idx_ready_o    (idx_ready_o),
      .idx_i          (idx_i),
      .breq_valid_o   (breq_valid_o),
      .breq_ready_i   (breq_ready_i),
      .breq_o         (breq_o)
  );

  // pass and record walk
  logic                         gen_valid_q;
  step_e                        gen_step_q;
  logic           [BlkDimW-1:0] gen_row_q;
  logic           [BlkIdxW-1:0] gen_first_q;
  logic           [BlkIdxW-1:0] gen_count_q;
  logic           [BlkIdxW-1:0] gen_pos_q;
  logic           [BlkIdxW-1:0] gen_left_q;
  logic           [BlkDimW-1:0] gen_col_base_q;
  logic           [BlkDimW-1:0] gen_col_left_q;
  logic                         gen_first_panel_q;
  logic                         gen_half_q;
  logic                         gen_last_panel;
  logic                         gen_fire;
  logic                         gen_row_done;
  irz_gemm_win_t                gen_win;

  logic                         feed_valid_q;
  irz_gemm_feed_t               feed_q;
  logic                         aload_room;

  assign gen_last_panel = (gen_col_left_q <= panel_q);
  assign gen_fire = gen_valid_q && (!feed_valid_q || feed_ready_i) &&
      ((gen_step_q != StepStart) || aload_room) && !flush;
  assign gen_row_done = gen_fire && (gen_step_q == StepEnd) && gen_last_panel;
  assign win_row_pop = win_row_valid && (!gen_valid_q || gen_row_done) && !flush;

  assign gen_win = '{
          half: gen_half_q,
          row0: gen_row_q,
          rows: WinRowsW'(1),
          wlog: '0,
          col_base: gen_col_base_q,
          first_panel: gen_first_panel_q,
          last_panel: gen_last_panel,
          fifo: 1'b1
      };

  always_ff @(posedge clk_i or negedge rst_n) begin
    if (!rst_n) begin
      gen_valid_q <= 1'b0;
      gen_step_q  <= StepStart;
      gen_half_q  <= 1'b0;
    end else if (flush) begin
      gen_valid_q <= 1'b0;
      gen_step_q  <= StepStart;
      gen_half_q  <= 1'b0;
    end else begin
      if (win_row_pop) begin
        gen_valid_q <= 1'b1;
      end else if (gen_row_done) begin
        gen_valid_q <= 1'b0;
      end

      if (win_row_pop) begin
        gen_step_q <= StepStart;
      end else if (gen_fire) begin
        case (gen_step_q)
          StepStart: gen_step_q <= (gen_count_q == '0) ? StepEnd : StepMember;
          StepMember: gen_step_q <= (gen_left_q == BlkIdxW'(1)) ? StepEnd : StepMember;
          default: gen_step_q <= StepStart;
        endcase
      end

      if (gen_fire && (gen_step_q == StepEnd)) begin
        gen_half_q <= !gen_half_q;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (win_row_pop) begin
      gen_row_q <= win_row.row;
      gen_first_q <= win_row.first;
      gen_count_q <= win_row.count;
      gen_col_base_q <= '0;
      gen_col_left_q <= nb_q;
      gen_first_panel_q <= 1'b1;
    end else if (gen_fire) begin
      case (gen_step_q)
        StepStart: begin
          gen_pos_q  <= gen_first_q;
          gen_left_q <= gen_count_q;
        end
        StepMember: begin
          gen_pos_q  <= gen_pos_q + 1'b1;
          gen_left_q <= gen_left_q - 1'b1;
        end
        default: begin
          gen_col_base_q <= gen_col_base_q + panel_q;
          gen_col_left_q <= gen_col_left_q - panel_q;
          gen_first_panel_q <= 1'b0;
        end
      endcase
    end
  end

  // feed register
  always_ff @(posedge clk_i or negedge rst_n) begin
    if (!rst_n) begin
      feed_valid_q <= 1'b0;
    end else if (flush) begin
      feed_valid_q <= 1'b0;
    end else if (gen_fire) begin
      feed_valid_q <= 1'b1;
    end else if (feed_ready_i) begin
      feed_valid_q <= 1'b0;
    end
  end

  always_ff @(posedge clk_i) begin
    if (gen_fire) begin
      feed_q <= '{
          kind:
          (
          gen_step_q == StepStart
          ) ?
          FeedWinStart
          : (
          (gen_step_q == StepMember) ? FeedMember : FeedWinEnd
          ),
          win: gen_win,
          pos: (gen_step_q == StepMember) ? gen_pos_q : gen_first_q,
          row: '0,
          last: (gen_step_q == StepMember)
      };
    end
  end

  assign feed_valid_o = feed_valid_q && !flush;
  assign feed_o = feed_q;

  // aload queue, filled at every window start
  logic                            aload_valid;
  /* verilator lint_off UNUSEDSIGNAL */
  logic [$clog2(AloadDepth+1)-1:0] aload_count;
  /* verilator lint_on UNUSEDSIGNAL */

  irz_fifo #(
      .T    (irz_gemm_aload_t),
      .Depth(AloadDepth)
  ) u_aload (
      .clk_i      (clk_i),
      .rst_ni     (rst_n),
      .flush_i    (flush),
      .in_valid_i (gen_fire && (gen_step_q == StepStart)),
      .in_ready_o (aload_room),
      .in_data_i  ('{half: gen_half_q, fifo: 1'b1, first: gen_first_q, count: gen_count_q}),
      .out_valid_o(aload_valid),
      .out_ready_i(aload_ready_i && !flush),
      .out_data_o (aload_o),
      .count_o    (aload_count)
  );

  assign aload_valid_o = aload_valid && !flush;

  assign idle_o = !active_q && !win_row_valid && !gen_valid_q && !feed_valid_q && !aload_valid &&
      !breq_busy;

`ifndef SYNTHESIS
  logic               row_seen_q;
  logic [BlkDimW-1:0] row_next_q;

  always_ff @(posedge clk_i or negedge rst_n) begin
    if (!rst_n) begin
      row_seen_q <= 1'b0;
    end else if (flush) begin
      row_seen_q <= 1'b0;
    end else if (row_fire) begin
      row_seen_q <= 1'b1;
    end
  end

  always_ff @(posedge clk_i) begin
    if (flush) begin
      row_next_q <= '0;
    end else if (row_fire) begin
      row_next_q <= row_i.row + 1'b1;
    end
  end

  row_hold_a :
  assert property (@(posedge clk_i) disable iff (!rst_n || flush)
      row_valid_i && !row_ready_o && active_q |=> row_valid_i && $stable(
      row_i
  ));
  row_order_a :
  assert property (@(posedge clk_i) disable iff (!rst_n || flush)
      row_fire |-> row_i.row == (row_seen_q ? row_next_q : '0));
  feed_hold_a :
  assert property (@(posedge clk_i) disable iff (!rst_n || flush)
      feed_valid_o && !feed_ready_i |=> feed_valid_o && $stable(
      feed_o
  ));
  aload_hold_a :
  assert property (@(posedge clk_i) disable iff (!rst_n || flush)
      aload_valid_o && !aload_ready_i |=> aload_valid_o && $stable(
      aload_o
  ));
  member_in_row_a :
  assert property (@(posedge clk_i) disable iff (!rst_n || flush)
      gen_fire && (gen_step_q == StepMember) |-> gen_left_q != '0);
  pass_in_row_a :
  assert property (@(posedge clk_i) disable iff (!rst_n || flush)
      gen_valid_q |-> gen_col_left_q != '0);
  quiet_when_idle_a :
  assert property (@(posedge clk_i) disable iff (!rst_n)
      idle_o |-> !feed_valid_o && !aload_valid_o && !breq_valid_o && !idx_req_valid_o);
`endif

endmodule
