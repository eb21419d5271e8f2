module irz_gemm_scan_walk (
    input  logic                        clk_i,
    input  logic                        rst_ni,
    input  logic                        start_i,
    input  irz_pkg::axi_addr_t          a_colidx_i,
    input  logic                        kill_i,
    output logic                        busy_o,
    output logic                        err_valid_o,
    output irz_pkg::irz_err_t           err_o,
    output logic                        done_o,
    input  logic                        seg_valid_i,
    output logic                        seg_ready_o,
    input  irz_gemm_scan_pkg::seg_t     seg_i,
    input  logic                        look_valid_i,
    output logic                        look_ready_o,
    input  irz_gemm_scan_pkg::lookup_t  look_i,
    input  logic                        fill_valid_i,
    output logic                        fill_ready_o,
    input  irz_gemm_scan_pkg::brow_t    fill_i,
    output logic                        sum_valid_o,
    input  logic                        sum_ready_i,
    output irz_gemm_scan_pkg::row_sum_t sum_o,
    output logic                        plan_valid_o,
    input  logic                        plan_ready_i,
    output irz_pkg::irz_gemm_plan_t     plan_o
);

  import irz_pkg::*;
  import irz_gemm_scan_pkg::*;

  localparam int unsigned OutDepth = 4;
  localparam int unsigned OutCountW = $clog2(OutDepth + 1);

  typedef struct packed {
    seg_kind_e          kind;
    logic               final_window;
    logic               has_index;
    logic               row_first;
    logic               row_last;
    logic               miss;
    logic [BlkDimW-1:0] row;
    pos_t               first;
    pos_t               count;
    pos_t               pos;
    col_t               k;
    irz_gemm_win_t      win;
  } step_t;

  logic                           w2_valid_q;
  step_t                          w2_q;
  brow_t                          w2_fill_q;
  pos_t                           index_q;
  logic                           half_q;
  irz_gemm_win_t                  win_q;
  pos_t                           a_first_q;
  pos_t                           a_count_q;
  logic                           ext_has_q;
  col_t                           ext_min_q;
  col_t                           ext_max_q;
  logic                           done_q;
  logic                           halted_q;
  logic                           err_valid_q;
  irz_err_t                       err_q;
  col_t                           prev_k_q;
  logic                           bad_order;

  logic                           row_seg;
  logic                           empty_seg;
  logic                           out_room;
  logic                           step;
  logic                           take_index;
  brow_t                          ram_rdata;
  brow_t                          brow;
  logic                           has_blocks;
  logic                           ext_has;
  col_t                           ext_min;
  col_t                           ext_max;
  logic                           plan_push;
  irz_gemm_plan_t                 plan_in;
  logic                           plan_in_ready;
  logic                           sum_push;
  logic                           sum_in_ready;
  logic           [OutCountW-1:0] plan_count;
  logic           [OutCountW-1:0] sum_count;

  // one index or one window mark per cycle, with room for it in both outputs
  assign row_seg = (seg_i.kind == SegRow) || (seg_i.kind == SegReplay);
  assign empty_seg = !row_seg || (seg_i.count == '0);
  assign out_room = (plan_count <= OutCountW'(OutDepth - 2)) &&
      (sum_count <= OutCountW'(OutDepth - 2));
  assign take_index = !halted_q && seg_valid_i && !empty_seg && look_valid_i &&
      (!look_i.miss || fill_valid_i) && out_room;
  assign step = (!halted_q && seg_valid_i && empty_seg && out_room) || take_index;
  assign seg_ready_o = step && (empty_seg || (index_q == seg_i.count - 1'b1));
  assign look_ready_o = take_index;
  assign fill_ready_o = take_index && look_i.miss;

  // b row table, written in index order so every hit reads the fill of the latest miss before it
  irz_ram_1r1w #(
      .Width($bits(brow_t)),
      .Depth(TableSlots)
  ) u_table (
      .clk_i  (clk_i),
      .we_i   (take_index && look_i.miss),
      .waddr_i(look_i.k[SlotW-1:0]),
      .wdata_i(fill_i),
      .re_i   (take_index && !look_i.miss),
      .raddr_i(look_i.k[SlotW-1:0]),
      .rdata_o(ram_rdata)
  );

  // indices of a row must increase
  assign bad_order = w2_valid_q && w2_q.has_index && !w2_q.row_first && (w2_q.k <= prev_k_q);

  // row extent
  assign brow = w2_q.miss ? w2_fill_q : ram_rdata;
  assign has_blocks = w2_q.has_index && (brow.b_count != '0);
  always_comb begin
    ext_has = w2_q.row_first ? 1'b0 : ext_has_q;
    ext_min = ext_min_q;
    ext_max = ext_max_q;
    if (has_blocks) begin
      ext_min = (!ext_has || (brow.first_col < ext_min_q)) ? brow.first_col : ext_min_q;
      ext_max = (!ext_has || (brow.last_col > ext_max_q)) ? brow.last_col : ext_max_q;
      ext_has = 1'b1;
    end
  end

  // outputs
  always_comb begin
    plan_push = 1'b0;
    sum_push = 1'b0;
    plan_in = '{
        kind: PlanEntry,
        win: win_q,
        a_first: a_first_q,
        a_count: a_count_q,
        row: BlkRowTagW'(w2_q.row),
        pos: w2_q.pos,
        k: w2_q.k,
        b_first: brow.b_first,
        b_count: brow.b_count
    };
    if (w2_valid_q && !bad_order) begin
      case (w2_q.kind)
        SegWinStart: begin
          plan_push = 1'b1;
          plan_in.kind = PlanWinStart;
          plan_in.win = w2_q.win;
          plan_in.win.half = half_q;
          plan_in.a_first = w2_q.first;
          plan_in.a_count = w2_q.count;
        end
        SegWinEnd: begin
          plan_push = 1'b1;
          plan_in.kind = PlanWinEnd;
        end
        SegReplay: begin
          plan_push = has_blocks;
        end
        default: begin
          sum_push = w2_q.row_last;
        end
      endcase
    end
  end

  irz_fifo #(
      .T    (irz_gemm_plan_t),
      .Depth(OutDepth)
  ) u_plan (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (kill_i || start_i),
      .in_valid_i (plan_push),
      .in_ready_o (plan_in_ready),
      .in_data_i  (plan_in),
      .out_valid_o(plan_valid_o),
      .out_ready_i(plan_ready_i),
      .out_data_o (plan_o),
      .count_o    (plan_count)
  );

  irz_fifo #(
      .T    (row_sum_t),
      .Depth(OutDepth)
  ) u_sum (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .flush_i(kill_i || start_i),
      .in_valid_i(sum_push),
      .in_ready_o(sum_in_ready),
      .in_data_i(
      '{
          row: w2_q.row,
          first: w2_q.first,
          count: w2_q.count,
          has_ext: ext_has,
          min_col: ext_min,
          max_col: ext_max
      }
      ),
      .out_valid_o(sum_valid_o),
      .out_ready_i(sum_ready_i),
      .out_data_o(sum_o),
      .count_o(sum_count)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      w2_valid_q <= 1'b0;
      index_q <= '0;
      half_q <= 1'b0;
      done_q <= 1'b0;
      halted_q <= 1'b0;
      err_valid_q <= 1'b0;
      err_q <= '{code: StatusOk, addr: '0};
    end else if (kill_i || start_i) begin
      halted_q <= 1'b0;
      err_valid_q <= 1'b0;
      w2_valid_q <= 1'b0;
      index_q <= '0;
      half_q <= 1'b0;
      done_q <= 1'b0;
    end else begin
      w2_valid_q <= step;
      done_q <= 1'b0;
      err_valid_q <= 1'b0;

      if (bad_order && !halted_q) begin
        halted_q <= 1'b1;
        err_valid_q <= 1'b1;
        err_q <= '{code: StatusBadColidx, addr: a_colidx_i + {29'd0, w2_q.pos, 2'd0}};
      end

      if (take_index) begin
        index_q <= seg_ready_o ? '0 : index_q + 1'b1;
      end

      if (w2_valid_q && (w2_q.kind == SegWinStart)) begin
        half_q <= !half_q;
      end

      if (w2_valid_q && (w2_q.kind == SegWinEnd)) begin
        done_q <= w2_q.final_window;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (step) begin
      w2_q <= '{
          kind: seg_i.kind,
          final_window: seg_i.final_window,
          has_index: take_index,
          row_first: index_q == '0,
          row_last: seg_ready_o,
          miss: look_i.miss,
          row: seg_i.row,
          first: seg_i.first,
          count: seg_i.count,
          pos: seg_i.first + index_q,
          k: look_i.k,
          win: seg_i.win
      };
      w2_fill_q <= fill_i;
    end

    if (w2_valid_q && w2_q.has_index) begin
      prev_k_q <= w2_q.k;
    end

    if (w2_valid_q) begin
      ext_has_q <= ext_has;
      ext_min_q <= ext_min;
      ext_max_q <= ext_max;
    end

    if (w2_valid_q && (w2_q.kind == SegWinStart)) begin
      win_q <= w2_q.win;
      win_q.half <= half_q;
      a_first_q <= w2_q.first;
      a_count_q <= w2_q.count;
    end
  end

  assign done_o = done_q;
  assign err_valid_o = err_valid_q;
  assign err_o = err_q;
  assign busy_o = halted_q || err_valid_q || w2_valid_q || plan_valid_o || sum_valid_o;

`ifndef SYNTHESIS
  property p_plan_room;
    @(posedge clk_i) disable iff (!rst_ni) plan_push |-> plan_in_ready;
  endproperty
  assert property (p_plan_room);

  property p_sum_room;
    @(posedge clk_i) disable iff (!rst_ni) sum_push |-> sum_in_ready;
  endproperty
  assert property (p_sum_room);

  property p_plan_hold;
    @(posedge clk_i) disable iff (!rst_ni || kill_i || start_i)
    plan_valid_o && !plan_ready_i |=> plan_valid_o && $stable(
        plan_o
    );
  endproperty
  assert property (p_plan_hold);

  property p_fill_with_miss;
    @(posedge clk_i) disable iff (!rst_ni) fill_ready_o |-> fill_valid_i;
  endproperty
  assert property (p_fill_with_miss);
`endif

endmodule
