module irz_gemm_scan_req (
    input  logic                                                            clk_i,
    input  logic                                                            rst_ni,
    input  logic                                                            start_i,
    /* verilator lint_off UNUSEDSIGNAL */
    input  irz_pkg::irz_cmd_t                                               cmd_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                                                            kill_i,
    input  logic                         [irz_gemm_scan_pkg::PanelColW-1:0] panel_cols_i,
    output logic                                                            busy_o,
    input  logic                                                            row_valid_i,
    output logic                                                            row_ready_o,
    input  irz_pkg::irz_spmv_row_t                                          row_i,
    input  logic                                                            dec_valid_i,
    output logic                                                            dec_ready_o,
    input  irz_gemm_scan_pkg::decision_t                                    dec_i,
    input  logic                                                            pass_valid_i,
    output logic                                                            pass_ready_o,
    input  irz_gemm_scan_pkg::col_t                                         pass_base_i,
    input  logic                                                            credit_return_i,
    output logic                                                            idx_req_valid_o,
    input  logic                                                            idx_req_ready_i,
    output irz_gemm_scan_pkg::idx_req_t                                     idx_req_o,
    output logic                                                            seg_valid_o,
    input  logic                                                            seg_ready_i,
    output irz_gemm_scan_pkg::seg_t                                         seg_o
);

  import irz_pkg::*;
  import irz_gemm_scan_pkg::*;

  localparam int unsigned GranuleWords = GranuleBytes / 4;
  localparam int unsigned RoomW = $clog2(GranuleWords + 1);

  typedef enum logic [2:0] {
    StateScan,
    StateWinStart,
    StateWinRow,
    StateWinEnd,
    StatePassStart,
    StatePassRow,
    StatePassEnd,
    StatePassWait
  } state_e;

  typedef struct packed {
    pos_t first;
    pos_t count;
  } row_info_t;

  state_e                                     state_q;
  irz_gemm_win_t                              win_q;
  logic          [              WinRowsW-1:0] rows_left_q;
  col_t                                       max_col_q;
  pos_t                                       a_first_q;
  pos_t                                       a_count_q;
  logic                                       final_q;
  axi_addr_t                                  chunk_addr_q;
  pos_t                                       chunk_left_q;
  logic                                       chunk_replay_q;
  logic          [                AheadW-1:0] ahead_q;
  logic                                       req_valid_q;
  idx_req_t                                   req_q;

  logic                                       info_in_ready;
  logic                                       info_valid;
  row_info_t                                  info_head;
  logic                                       info_pop;
  /* verilator lint_off UNUSEDSIGNAL */
  logic          [$clog2(RowInfoDepth+1)-1:0] info_count;
  logic          [               IdxPosW+1:0] last_word;
  /* verilator lint_on UNUSEDSIGNAL */

  logic          [                 RoomW-1:0] room;
  logic          [                 RoomW-1:0] take;
  logic                                       req_fire;
  logic                                       form;
  logic                                       chunk_idle;
  logic                                       row_take;
  logic                                       replay_load;
  pos_t                                       replay_first;
  pos_t                                       replay_count;
  logic          [             PanelColW-1:0] pass_end;
  logic                                       pass_last;
  logic                                       last_row_window;

  // rows waiting for their replay
  irz_fifo_ram #(
      .T    (row_info_t),
      .Depth(RowInfoDepth)
  ) u_row_info (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (kill_i || start_i),
      .in_valid_i (row_take),
      .in_ready_o (info_in_ready),
      .in_data_i  ('{first: row_i.first, count: row_i.count}),
      .out_valid_o(info_valid),
      .out_ready_i(info_pop),
      .out_data_o (info_head),
      .count_o    (info_count)
  );

  // index reads, at most one granule per request
  assign chunk_idle = (chunk_left_q == '0);
  assign room = RoomW'(GranuleWords) - RoomW'(chunk_addr_q[7:2]);
  assign take = (chunk_left_q < pos_t'(room)) ? RoomW'(chunk_left_q) : room;
  assign last_word = (IdxPosW + 2)'(chunk_addr_q[5:2]) + (IdxPosW + 2)'(take) - 1'b1;
  assign req_fire = req_valid_q && idx_req_ready_i;
  assign form = !chunk_idle && (32'(ahead_q) + 32'(take) <= AheadIndices) &&
      (!req_valid_q || idx_req_ready_i);
  assign idx_req_valid_o = req_valid_q;
  assign idx_req_o = req_q;

  // panel pass bounds
  assign pass_end = PanelColW'(win_q.col_base) + panel_cols_i;
  assign pass_last = PanelColW'(max_col_q) < pass_end;
  assign last_row_window = (BlkDimW'(dec_i.row0 + BlkDimW'(dec_i.rows)) == cmd_i.mb);

  // summary rows extend the running read, a replay waits until it has drained
  assign row_take = (state_q == StateScan) && !dec_valid_i && row_valid_i && info_in_ready &&
      seg_ready_i && (chunk_idle || !chunk_replay_q);
  assign row_ready_o = row_take;
  assign dec_ready_o = (state_q == StateScan) && chunk_idle;
  assign pass_ready_o = (state_q == StatePassWait);

  always_comb begin
    seg_valid_o = 1'b0;
    seg_o = '{
        kind: SegRow,
        final_window: final_q,
        row: row_i.row,
        first: row_i.first,
        count: row_i.count,
        win: win_q
    };
    info_pop = 1'b0;
    replay_load = 1'b0;
    replay_first = a_first_q;
    replay_count = a_count_q;

    case (state_q)
      StateScan: begin
        seg_valid_o = row_take;
      end
      StateWinStart: begin
        seg_valid_o = 1'b1;
        seg_o.kind  = SegWinStart;
        seg_o.first = a_first_q;
        seg_o.count = a_count_q;
        replay_load = seg_ready_i;
      end
      StateWinRow: begin
        seg_valid_o = (rows_left_q != '0) && info_valid;
        seg_o.kind = SegReplay;
        seg_o.row = BlkDimW'(win_q.rows - rows_left_q);
        seg_o.first = info_head.first;
        seg_o.count = info_head.count;
        info_pop = seg_valid_o && seg_ready_i;
      end
      StatePassStart: begin
        seg_valid_o = info_valid && chunk_idle;
        seg_o.kind = SegWinStart;
        seg_o.win.last_panel = pass_last;
        seg_o.first = info_head.first;
        seg_o.count = info_head.count;
        replay_load = seg_valid_o && seg_ready_i;
        replay_first = info_head.first;
        replay_count = info_head.count;
      end
      StatePassRow: begin
        seg_valid_o = 1'b1;
        seg_o.kind  = SegReplay;
        seg_o.row   = '0;
        seg_o.first = info_head.first;
        seg_o.count = info_head.count;
      end
      StateWinEnd, StatePassEnd: begin
        seg_valid_o = 1'b1;
        seg_o.kind = SegWinEnd;
        seg_o.final_window = final_q && ((state_q == StateWinEnd) || win_q.last_panel);
        info_pop = seg_ready_i && (state_q == StatePassEnd) && win_q.last_panel;
      end
      default: begin
      end
    endcase
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q <= StateScan;
      rows_left_q <= '0;
      chunk_left_q <= '0;
      chunk_replay_q <= 1'b0;
      ahead_q <= '0;
      final_q <= 1'b0;
      req_valid_q <= 1'b0;
    end else if (kill_i || start_i) begin
      state_q <= StateScan;
      rows_left_q <= '0;
      chunk_left_q <= '0;
      chunk_replay_q <= 1'b0;
      ahead_q <= '0;
      final_q <= 1'b0;
      req_valid_q <= 1'b0;
    end else begin
      ahead_q <= ahead_q + (form ? AheadW'(take) : '0) - AheadW'(credit_return_i);
      if (form) begin
        req_valid_q <= 1'b1;
      end else if (req_fire) begin
        req_valid_q <= 1'b0;
      end

      if (replay_load) begin
        chunk_left_q   <= replay_count;
        chunk_replay_q <= 1'b1;
      end else if (row_take) begin
        chunk_left_q   <= chunk_left_q - (form ? pos_t'(take) : '0) + row_i.count;
        chunk_replay_q <= 1'b0;
      end else if (form) begin
        chunk_left_q <= chunk_left_q - pos_t'(take);
      end

      case (state_q)
        StateScan: begin
          if (dec_valid_i && chunk_idle) begin
            final_q <= last_row_window;
            rows_left_q <= dec_i.rows;
            state_q <= dec_i.panel ? StatePassStart : StateWinStart;
          end
        end
        StateWinStart: begin
          if (seg_ready_i) begin
            state_q <= StateWinRow;
          end
        end
        StateWinRow: begin
          if (rows_left_q == '0) begin
            state_q <= StateWinEnd;
          end else if (info_valid && seg_ready_i) begin
            rows_left_q <= rows_left_q - 1'b1;
          end
        end
        StateWinEnd: begin
          if (seg_ready_i) begin
            state_q <= StateScan;
          end
        end
        StatePassStart: begin
          if (seg_valid_o && seg_ready_i) begin
            state_q <= StatePassRow;
          end
        end
        StatePassRow: begin
          if (seg_ready_i) begin
            state_q <= StatePassEnd;
          end
        end
        StatePassEnd: begin
          if (seg_ready_i) begin
            state_q <= win_q.last_panel ? StateScan : StatePassWait;
          end
        end
        StatePassWait: begin
          if (pass_valid_i) begin
            state_q <= StatePassStart;
          end
        end
        default: begin
          state_q <= StateScan;
        end
      endcase
    end
  end

  // window and read payload
  always_ff @(posedge clk_i) begin
    if ((state_q == StateScan) && dec_valid_i && chunk_idle) begin
      win_q <= '{
          half: 1'b0,
          row0: dec_i.row0,
          rows: dec_i.rows,
          wlog: dec_i.wlog,
          col_base: dec_i.col_base,
          first_panel: 1'b1,
          last_panel: !dec_i.panel,
          fifo: dec_i.rows == WinRowsW'(1)
      };
      max_col_q <= dec_i.max_col;
      a_first_q <= dec_i.a_first;
      a_count_q <= dec_i.a_count;
    end
    if ((state_q == StatePassStart) && seg_valid_o && seg_ready_i) begin
      win_q.last_panel <= pass_last;
    end
    if ((state_q == StatePassEnd) && seg_ready_i) begin
      win_q.first_panel <= 1'b0;
    end
    if ((state_q == StatePassWait) && pass_valid_i) begin
      win_q.col_base <= pass_base_i;
    end

    if (replay_load || (row_take && chunk_idle)) begin
      chunk_addr_q <= cmd_i.desc.a_colidx + {29'd0, replay_load ? replay_first : row_i.first, 2'd0};
    end else if (form) begin
      chunk_addr_q <= chunk_addr_q + {55'd0, take, 2'd0};
    end
    if (form) begin
      req_q <= '{
          addr: {chunk_addr_q[AxiAddrW-1:6], 6'd0},
          len: last_word[IdxPosW+:2],
          first_pos: chunk_addr_q[5:2],
          count: IdxCountW'(take)
      };
    end
  end

  assign busy_o = (state_q != StateScan) || (info_count != '0) || !chunk_idle || req_valid_q ||
      (ahead_q != '0);

`ifndef SYNTHESIS
  property p_req_hold;
    @(posedge clk_i) disable iff (!rst_ni || kill_i)
    idx_req_valid_o && !idx_req_ready_i |=> idx_req_valid_o && $stable(
        idx_req_o
    );
  endproperty
  assert property (p_req_hold);

  property p_seg_hold;
    @(posedge clk_i) disable iff (!rst_ni || kill_i || start_i)
    seg_valid_o && !seg_ready_i && (state_q != StateScan) |=> seg_valid_o && $stable(
        seg_o
    );
  endproperty
  assert property (p_seg_hold);

  property p_ahead_bound;
    @(posedge clk_i) disable iff (!rst_ni) 32'(ahead_q) <= AheadIndices;
  endproperty
  assert property (p_ahead_bound);

  property p_chunk_in_granule;
    @(posedge clk_i) disable iff (!rst_ni)
    idx_req_valid_o |-> (32'(idx_req_o.addr[7:6]) + 32'(idx_req_o.len)) < 32'd4;
  endproperty
  assert property (p_chunk_in_granule);

  property p_replay_after_drain;
    @(posedge clk_i) disable iff (!rst_ni) replay_load |-> chunk_idle;
  endproperty
  assert property (p_replay_after_drain);
`endif

endmodule
