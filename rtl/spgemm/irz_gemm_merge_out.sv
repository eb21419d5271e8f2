module irz_gemm_merge_out #(
    parameter irz_pkg::irz_cfg_t Cfg = irz_pkg::IrzDefaultCfg,
    localparam int unsigned ColEndW = irz_pkg::BlkDimW + 1
) (
    input  logic                                            clk_i,
    input  logic                                            rst_ni,
    input  logic                                            flush_i,
    input  logic                     [irz_pkg::BlkDimW-1:0] k_last_i,
    input  logic                     [                 1:0] k_tail_i,
    input  logic                                            fp64_i,
    input  logic                                            symbolic_i,
    input  logic                                            grp_valid_i,
    output logic                                            grp_ready_o,
    input  irz_pkg::irz_gemm_plan_t                         grp_i,
    input  logic                                            grp_first_i,
    input  logic                                            grp_last_i,
    output logic                                            range_job_valid_o,
    input  logic                                            range_job_ready_i,
    output logic                     [irz_pkg::BlkIdxW-1:0] range_job_first_o,
    output logic                     [irz_pkg::BlkIdxW-1:0] range_job_count_o,
    output logic                     [irz_pkg::BlkDimW-1:0] range_job_col_base_o,
    output logic                     [         ColEndW-1:0] range_job_col_end_o,
    input  logic                                            range_valid_i,
    output logic                                            range_ready_o,
    input  logic                     [irz_pkg::BlkIdxW-1:0] range_first_i,
    input  logic                     [irz_pkg::BlkIdxW-1:0] range_count_i,
    input  logic                                            range_beyond_valid_i,
    input  logic                     [irz_pkg::BlkDimW-1:0] range_beyond_i,
    output logic                                            col_job_valid_o,
    input  logic                                            col_job_ready_i,
    output logic                     [irz_pkg::BlkIdxW-1:0] col_job_first_o,
    output logic                     [irz_pkg::BlkIdxW-1:0] col_job_count_o,
    output logic                                            aload_valid_o,
    input  logic                                            aload_ready_i,
    output irz_pkg::irz_gemm_aload_t                        aload_o,
    output logic                                            feed_valid_o,
    input  logic                                            feed_ready_i,
    output irz_pkg::irz_gemm_feed_t                         feed_o,
    output logic                                            kgrp_valid_o,
    input  logic                                            kgrp_ready_i,
    output irz_pkg::irz_gemm_kgrp_t                         kgrp_o,
    output logic                                            pass_valid_o,
    input  logic                                            pass_ready_i,
    output logic                     [irz_pkg::BlkDimW-1:0] pass_base_o,
    output logic                                            idle_o
);

  import irz_pkg::*;

  localparam int unsigned HoldDepth = 64;
  localparam int unsigned HoldW = 320;
  localparam int unsigned RangeW = 128;
  localparam int unsigned FeedDepth = 512;
  localparam int unsigned FeedW = 128;
  localparam int unsigned KgrpDepth = 4;
  localparam int unsigned AloadDepth = 2;

  typedef struct packed {
    irz_gemm_plan_t rec;
    logic           first;
    logic           last;
    logic           panel;
    logic [3:0]     kmask;
  } hold_body_t;

  typedef struct packed {
    logic [HoldW-$bits(hold_body_t)-1:0] pad;
    hold_body_t                          body;
  } hold_t;

  typedef struct packed {
    logic [RangeW-2*BlkIdxW-BlkDimW-2:0] pad;
    logic                                beyond_valid;
    logic [BlkDimW-1:0]                  beyond;
    logic [BlkIdxW-1:0]                  first;
    logic [BlkIdxW-1:0]                  count;
  } range_t;

  typedef struct packed {
    logic [FeedW-$bits(irz_gemm_feed_t)-1:0] pad;
    irz_gemm_feed_t                          feed;
  } feed_word_t;

  logic                                       in_panel_q;
  logic            [             BlkDimW-1:0] in_col_base_q;
  logic            [             ColEndW-1:0] in_col_end_q;
  logic            [             ColEndW-1:0] panel_width;
  logic                                       panel_member;
  hold_t                                      hold_in;
  range_t                                     range_in;
  logic                                       hold_in_ready;
  logic                                       hold_push;
  logic                                       hold_valid;
  /* verilator lint_off UNUSEDSIGNAL */
  hold_t                                      hold_word;
  range_t                                     range_head;
  feed_word_t                                 feed_word;
  logic            [ $clog2(HoldDepth+1)-1:0] hold_fill;
  logic            [ $clog2(HoldDepth+1)-1:0] range_fill;
  logic            [ $clog2(FeedDepth+1)-1:0] feed_fill;
  logic            [ $clog2(KgrpDepth+1)-1:0] kgrp_fill;
  logic            [$clog2(AloadDepth+1)-1:0] aload_fill;
  /* verilator lint_on UNUSEDSIGNAL */
  hold_body_t                                 head;
  logic                                       hold_pop;
  logic                                       range_fifo_valid;
  logic                                       range_pop;
  irz_gemm_win_t                              out_win_q;
  logic            [             ColEndW-1:0] out_col_end;
  logic                                       pass_valid_q;
  logic            [             BlkDimW-1:0] pass_base_q;
  logic                                       beyond_has_q;
  logic            [             BlkDimW-1:0] beyond_min_q;

  logic                                       feed_room;
  logic                                       kgrp_room;
  logic                                       aload_room;
  logic                                       need_group;
  logic                                       drop;
  logic                                       fire;
  logic                                       feed_push;
  feed_word_t                                 feed_in;
  logic                                       kgrp_push;
  irz_gemm_kgrp_t                             kgrp_in;
  logic                                       aload_push;
  irz_gemm_aload_t                            aload_in;
  logic            [             BlkIdxW-1:0] group_first;
  logic            [             BlkIdxW-1:0] group_count;

  // window seen at the input
  assign panel_width = ColEndW'(acc_half_blocks(Cfg, fp64_i)) >> grp_i.win.wlog;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      in_panel_q <= 1'b0;
    end else if (flush_i) begin
      in_panel_q <= 1'b0;
    end else if (grp_valid_i && grp_ready_o && (grp_i.kind == PlanWinStart)) begin
      in_panel_q <= !(grp_i.win.first_panel && grp_i.win.last_panel);
    end
  end

  always_ff @(posedge clk_i) begin
    if (grp_valid_i && grp_ready_o && (grp_i.kind == PlanWinStart)) begin
      in_col_base_q <= grp_i.win.col_base;
      in_col_end_q  <= ColEndW'(grp_i.win.col_base) + panel_width;
    end
  end

  // kmask from the k dimension, only the last k-block is cut
  always_comb begin
    hold_in = '0;
    hold_in.body.rec = grp_i;
    hold_in.body.first = grp_first_i;
    hold_in.body.last = grp_last_i;
    hold_in.body.panel = in_panel_q;
    for (int kk = 0; kk < 4; kk++) begin
      hold_in.body.kmask[kk] = (grp_i.k < k_last_i) ||
          ((grp_i.k == k_last_i) && (2'(kk) <= k_tail_i));
    end
  end

  // panel members start their range walk on the way in
  assign panel_member = (grp_i.kind == PlanEntry) && in_panel_q;
  assign grp_ready_o = hold_in_ready && (!panel_member || range_job_ready_i);
  assign hold_push = grp_valid_i && grp_ready_o;
  assign range_job_valid_o = grp_valid_i && panel_member && hold_in_ready;
  assign range_job_first_o = grp_i.b_first;
  assign range_job_count_o = grp_i.b_count;
  assign range_job_col_base_o = in_col_base_q;
  assign range_job_col_end_o = in_col_end_q;

  irz_fifo_ram #(
      .T    (hold_t),
      .Depth(HoldDepth)
  ) u_hold_fifo (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (flush_i),
      .in_valid_i (hold_push),
      .in_ready_o (hold_in_ready),
      .in_data_i  (hold_in),
      .out_valid_o(hold_valid),
      .out_ready_i(hold_pop),
      .out_data_o (hold_word),
      .count_o    (hold_fill)
  );

  assign range_in = '{
          pad: '0,
          beyond_valid: range_beyond_valid_i,
          beyond: range_beyond_i,
          first: range_first_i,
          count: range_count_i
      };

  // range walks return in order and never outnumber the held members
  irz_fifo_ram #(
      .T    (range_t),
      .Depth(HoldDepth)
  ) u_range_fifo (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (flush_i),
      .in_valid_i (range_valid_i),
      .in_ready_o (range_ready_o),
      .in_data_i  (range_in),
      .out_valid_o(range_fifo_valid),
      .out_ready_i(range_pop),
      .out_data_o (range_head),
      .count_o    (range_fill)
  );

  assign head = hold_word.body;

  // head record to the output streams
  always_comb begin
    need_group = 1'b0;
    drop = 1'b0;
    fire = 1'b0;
    group_first = head.rec.b_first;
    group_count = head.rec.b_count;
    if (hold_valid) begin
      case (head.rec.kind)
        PlanWinStart: fire = feed_room && (aload_room || symbolic_i);
        PlanWinEnd:   fire = feed_room;
        default: begin
          if (head.panel) begin
            group_first = range_head.first;
            group_count = range_head.count;
            need_group = 1'b1;
            drop = (range_head.count == '0);
            fire = range_fifo_valid && (drop || (feed_room && kgrp_room && col_job_ready_i));
          end else begin
            need_group = head.first;
            fire = feed_room && (!head.first || (kgrp_room && col_job_ready_i));
          end
        end
      endcase
    end
  end

  assign hold_pop = fire;
  assign range_pop = fire && head.panel && (head.rec.kind == PlanEntry);
  assign feed_push = fire && !drop;
  assign kgrp_push = fire && need_group && !drop;
  assign col_job_valid_o = hold_valid && need_group && !drop && feed_room && kgrp_room &&
      (!head.panel || range_fifo_valid);
  assign col_job_first_o = group_first;
  assign col_job_count_o = group_count;
  assign aload_push = fire && (head.rec.kind == PlanWinStart) && !symbolic_i;

  always_ff @(posedge clk_i) begin
    if (fire && (head.rec.kind == PlanWinStart)) begin
      out_win_q <= head.rec.win;
    end
  end

  // next panel base: the smallest column at or beyond this pass's end over the row's B rows,
  // rounded down to 8, reported to the row scan when a pass that is not the row's last ends
  assign out_col_end = ColEndW'(out_win_q.col_base) + (ColEndW'(acc_half_blocks(
      Cfg, fp64_i
  )) >> out_win_q.wlog);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pass_valid_q <= 1'b0;
      beyond_has_q <= 1'b0;
    end else if (flush_i) begin
      pass_valid_q <= 1'b0;
      beyond_has_q <= 1'b0;
    end else begin
      if (fire && (head.rec.kind == PlanWinStart)) begin
        beyond_has_q <= 1'b0;
      end else if (range_pop && range_head.beyond_valid) begin
        beyond_has_q <= 1'b1;
      end
      if (fire && (head.rec.kind == PlanWinEnd) && !out_win_q.last_panel) begin
        pass_valid_q <= 1'b1;
      end else if (pass_ready_i) begin
        pass_valid_q <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (range_pop && range_head.beyond_valid &&
        (!beyond_has_q || (range_head.beyond < beyond_min_q))) begin
      beyond_min_q <= range_head.beyond;
    end
    if (fire && (head.rec.kind == PlanWinEnd)) begin
      pass_base_q <= beyond_has_q ? {beyond_min_q[BlkDimW-1:3], 3'b000} :
                                    BlkDimW'(out_col_end & ~ColEndW'(7));
    end
  end

  assign pass_valid_o = pass_valid_q;
  assign pass_base_o  = pass_base_q;

  always_comb begin
    feed_in = '0;
    feed_in.feed.pos = head.rec.pos;
    feed_in.feed.row = head.rec.row;
    feed_in.feed.last = head.panel || head.last;
    case (head.rec.kind)
      PlanWinStart: begin
        feed_in.feed.kind = FeedWinStart;
        feed_in.feed.win  = head.rec.win;
        feed_in.feed.pos  = '0;
        feed_in.feed.row  = '0;
        feed_in.feed.last = 1'b0;
      end
      PlanWinEnd: begin
        feed_in.feed.kind = FeedWinEnd;
        feed_in.feed.win  = out_win_q;
        feed_in.feed.pos  = '0;
        feed_in.feed.row  = '0;
        feed_in.feed.last = 1'b0;
      end
      default: begin
        feed_in.feed.kind = FeedMember;
        feed_in.feed.win  = out_win_q;
      end
    endcase
  end

  assign kgrp_in = '{
          k: head.rec.k,
          kmask: head.kmask,
          b_first: group_first,
          b_count: group_count
      };
  assign aload_in = '{
          half: head.rec.win.half,
          fifo: head.rec.win.fifo,
          first: head.rec.a_first,
          count: head.rec.a_count
      };

  // output queues
  irz_fifo_ram #(
      .T    (feed_word_t),
      .Depth(FeedDepth)
  ) u_feed_fifo (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (flush_i),
      .in_valid_i (feed_push),
      .in_ready_o (feed_room),
      .in_data_i  (feed_in),
      .out_valid_o(feed_valid_o),
      .out_ready_i(feed_ready_i),
      .out_data_o (feed_word),
      .count_o    (feed_fill)
  );

  assign feed_o = feed_word.feed;

  irz_fifo #(
      .T    (irz_gemm_kgrp_t),
      .Depth(KgrpDepth)
  ) u_kgrp_fifo (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (flush_i),
      .in_valid_i (kgrp_push),
      .in_ready_o (kgrp_room),
      .in_data_i  (kgrp_in),
      .out_valid_o(kgrp_valid_o),
      .out_ready_i(kgrp_ready_i),
      .out_data_o (kgrp_o),
      .count_o    (kgrp_fill)
  );

  irz_fifo #(
      .T    (irz_gemm_aload_t),
      .Depth(AloadDepth)
  ) u_aload_fifo (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (flush_i),
      .in_valid_i (aload_push),
      .in_ready_o (aload_room),
      .in_data_i  (aload_in),
      .out_valid_o(aload_valid_o),
      .out_ready_i(aload_ready_i),
      .out_data_o (aload_o),
      .count_o    (aload_fill)
  );

  // a ram queue raises out_valid a cycle after its push, so idle looks at the counts
  assign idle_o = (hold_fill == '0) && (range_fill == '0) && (feed_fill == '0) &&
      (kgrp_fill == '0) && (aload_fill == '0) && !pass_valid_q;

`ifndef SYNTHESIS
  property p_range_room;
    @(posedge clk_i) disable iff (!rst_ni) range_valid_i |-> range_ready_o;
  endproperty
  assert property (p_range_room);

  property p_range_needs_member;
    @(posedge clk_i) disable iff (!rst_ni) range_fifo_valid |-> hold_valid;
  endproperty
  assert property (p_range_needs_member);

  property p_panel_single_member;
    @(posedge clk_i) disable iff (!rst_ni)
        hold_valid && head.panel && (head.rec.kind == PlanEntry) |-> head.first && head.last;
  endproperty
  assert property (p_panel_single_member);

  property p_col_job_fires;
    @(posedge clk_i) disable iff (!rst_ni) col_job_valid_o && col_job_ready_i |-> fire;
  endproperty
  assert property (p_col_job_fires);

  property p_grp_hold;
    @(posedge clk_i) disable iff (!rst_ni || flush_i)
        grp_valid_i && !grp_ready_o |=> grp_valid_i && $stable(
        grp_i
    );
  endproperty
  assert property (p_grp_hold);
`endif

endmodule
