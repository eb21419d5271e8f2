module irz_gemm_scan_bfetch (
    input  logic                     clk_i,
    input  logic                     rst_ni,
    input  logic                     start_i,
    /* verilator lint_off UNUSEDSIGNAL */
    input  irz_pkg::irz_cmd_t        cmd_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                     kill_i,
    output logic                     busy_o,
    output logic                     err_valid_o,
    output irz_pkg::irz_err_t        err_o,
    input  logic                     miss_valid_i,
    output logic                     miss_ready_o,
    input  irz_gemm_scan_pkg::col_t  miss_k_i,
    output logic                     rd_req_valid_o,
    input  logic                     rd_req_ready_i,
    output irz_pkg::irz_rd_req_t     rd_req_o,
    input  logic                     rd_rsp_valid_i,
    output logic                     rd_rsp_ready_o,
    input  irz_pkg::irz_rd_rsp_t     rd_rsp_i,
    output logic                     fill_valid_o,
    input  logic                     fill_ready_i,
    output irz_gemm_scan_pkg::brow_t fill_o
);

  import irz_pkg::*;
  import irz_gemm_scan_pkg::*;

  localparam int unsigned RecordDepth = 32;
  localparam int unsigned OrderDepth = 64;
  localparam int unsigned ReserveW = $clog2(RecordDepth + 1);
  localparam int unsigned BeatAddrW = AxiAddrW - 6;
  localparam int unsigned EntriesPerBeat = BeatBytes / 8;
  localparam int unsigned EntryPosW = $clog2(EntriesPerBeat);
  localparam int unsigned WordPosW = $clog2(BeatBytes / 4);

  typedef logic [BeatAddrW-1:0] beat_addr_t;

  // row pointer read of one missed row
  typedef struct packed {
    col_t       k;
    axi_addr_t  addr;
    logic [1:0] new_beats;
  } rrec_t;

  typedef struct packed {
    pos_t b_first;
    pos_t b_count;
    pos_t b_last;
  } crec_t;

  // index read of one missed row
  typedef struct packed {
    pos_t                b_first;
    pos_t                b_count;
    logic [1:0]          new_beats;
    logic [WordPosW-1:0] first_word;
    logic [WordPosW-1:0] last_word;
    logic                first_in_older;
  } ctag_t;

  typedef enum logic {
    KindRowptr = 1'b0,
    KindColidx = 1'b1
  } kind_e;

  logic                                   halted_q;
  logic                                   err_valid_q;
  irz_err_t                               err_q;

  // miss address stage
  logic                                   m1_valid_q;
  col_t                                   m1_k_q;
  axi_addr_t                              m1_addr_q;
  logic                                   m1_take;

  // row pointer requests
  logic                                   r_last_valid_q;
  beat_addr_t                             r_last_beat_q;
  logic       [                      1:0] r_pending_q;
  beat_addr_t                             r_next_beat_q;
  beat_addr_t                             m1_beat;
  logic                                   m1_straddle;
  logic                                   m1_reuse;
  logic       [                      1:0] m1_beats;
  logic       [             ReserveW-1:0] reserved_q;
  logic                                   rrec_ready;
  logic                                   rrec_valid;
  rrec_t                                  rrec_head;
  logic                                   rrec_pop;
  logic                                   r_req_valid;

  // index requests
  logic                                   crec_in_ready;
  logic                                   crec_push;
  crec_t                                  crec_in;
  logic                                   crec_valid;
  crec_t                                  crec_head;
  logic                                   crec_pop;
  logic                                   c1_valid_q;
  pos_t                                   c1_first_q;
  pos_t                                   c1_count_q;
  /* verilator lint_off UNUSEDSIGNAL */
  axi_addr_t                              c1_first_addr_q;
  axi_addr_t                              c1_last_addr_q;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                                   c_last_valid_q;
  beat_addr_t                             c_last_beat_q;
  logic       [                      1:0] c_pending_q;
  beat_addr_t                             c_first_beat_q;
  beat_addr_t                             c_second_beat_q;
  beat_addr_t                             c1_first_beat;
  beat_addr_t                             c1_last_beat;
  logic       [                      1:0] c1_beats;
  logic                                   c1_go;
  logic                                   ctag_ready;
  logic                                   ctag_valid;
  ctag_t                                  ctag_head;
  logic                                   ctag_pop;
  logic                                   c_req_valid;

  // request order
  logic                                   order_ready;
  logic                                   order_valid;
  kind_e                                  order_head;
  logic                                   req_fire;
  kind_e                                  req_kind;
  logic                                   lock_q;
  kind_e                                  lock_kind_q;
  logic                                   rsp_fire;

  // row pointer responses
  logic                                   rh_active_q;
  /* verilator lint_off UNUSEDSIGNAL */
  rrec_t                                  rh_q;
  ctag_t                                  ch_q;
  /* verilator lint_on UNUSEDSIGNAL */
  logic       [                      1:0] rh_need_q;
  logic       [          BeatBytes*8-1:0] r_hold_q;
  logic       [                     63:0] r_older_last_q;
  logic                                   rh_beat;
  logic                                   rh_eval;
  logic                                   e_valid_q;
  col_t                                   e_k_q;
  axi_addr_t                              e_addr_q;
  logic       [                     63:0] e_entry_q;
  logic       [                     63:0] e_next_q;
  logic                                   e_bad_first;
  logic                                   e_bad_last;
  logic                                   e_bad_order;
  logic                                   e_bad_nnz;
  logic                                   e_bad;
  logic       [            EntryPosW-1:0] rh_pos;

  // index responses
  logic                                   ch_active_q;
  logic       [                      1:0] ch_need_q;
  logic       [          BeatBytes*8-1:0] c_hold_q;
  logic       [          BeatBytes*8-1:0] c_older_q;
  logic                                   ch_beat;
  logic                                   ch_eval;
  logic                                   f_valid_q;
  pos_t                                   f_first_q;
  pos_t                                   f_count_q;
  logic       [                     31:0] f_first_raw_q;
  logic       [                     31:0] f_last_raw_q;
  col_t                                   f_first;
  col_t                                   f_last;
  logic                                   fill_in_ready;
  /* verilator lint_off UNUSEDSIGNAL */
  logic       [  $clog2(FillDepth+1)-1:0] fill_count;
  logic       [$clog2(RecordDepth+1)-1:0] rrec_count;
  logic       [$clog2(RecordDepth+1)-1:0] crec_count;
  logic       [$clog2(RecordDepth+1)-1:0] ctag_count;
  logic       [ $clog2(OrderDepth+1)-1:0] order_count;
  /* verilator lint_on UNUSEDSIGNAL */

  // row pointer entries k and k + 1, reusing the last beat read
  assign m1_beat = m1_addr_q[AxiAddrW-1:6];
  assign m1_straddle = (m1_addr_q[5:3] == EntryPosW'(EntriesPerBeat - 1));
  assign m1_reuse = r_last_valid_q && (r_last_beat_q == m1_beat);
  assign m1_beats = 2'(!m1_reuse) + 2'(m1_straddle);
  assign m1_take = m1_valid_q && !halted_q && (r_pending_q == '0) && rrec_ready &&
      (32'(reserved_q) < RecordDepth);
  assign miss_ready_o = !m1_valid_q || m1_take;

  irz_fifo_ram #(
      .T    (rrec_t),
      .Depth(RecordDepth)
  ) u_rrec (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (kill_i || start_i),
      .in_valid_i (m1_take),
      .in_ready_o (rrec_ready),
      .in_data_i  ('{k: m1_k_q, addr: m1_addr_q, new_beats: m1_beats}),
      .out_valid_o(rrec_valid),
      .out_ready_i(rrec_pop),
      .out_data_o (rrec_head),
      .count_o    (rrec_count)
  );

  assign r_req_valid = (r_pending_q != '0);

  // index reads of first and last block, reusing the last beat read
  assign c1_first_beat = c1_first_addr_q[AxiAddrW-1:6];
  assign c1_last_beat = c1_last_addr_q[AxiAddrW-1:6];
  assign c1_beats = (c1_count_q == '0) ? 2'd0 :
      2'(!(c_last_valid_q && (c_last_beat_q == c1_first_beat))) +
      2'(c1_first_beat != c1_last_beat);
  assign c1_go = c1_valid_q && !halted_q && (c_pending_q == '0) && ctag_ready;
  assign crec_pop = crec_valid && (!c1_valid_q || c1_go);

  irz_fifo_ram #(
      .T    (crec_t),
      .Depth(RecordDepth)
  ) u_crec (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (kill_i || start_i),
      .in_valid_i (crec_push),
      .in_ready_o (crec_in_ready),
      .in_data_i  (crec_in),
      .out_valid_o(crec_valid),
      .out_ready_i(crec_pop),
      .out_data_o (crec_head),
      .count_o    (crec_count)
  );

  irz_fifo_ram #(
      .T    (ctag_t),
      .Depth(RecordDepth)
  ) u_ctag (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .flush_i(kill_i || start_i),
      .in_valid_i(c1_go),
      .in_ready_o(ctag_ready),
      .in_data_i(
      '{
          b_first: c1_first_q,
          b_count: c1_count_q,
          new_beats: c1_beats,
          first_word: c1_first_addr_q[2+:WordPosW],
          last_word: c1_last_addr_q[2+:WordPosW],
          first_in_older: c1_first_beat != c1_last_beat
      }
      ),
      .out_valid_o(ctag_valid),
      .out_ready_i(ctag_pop),
      .out_data_o(ctag_head),
      .count_o(ctag_count)
  );

  assign c_req_valid = (c_pending_q != '0);

  // one beat per request, index reads first unless a row pointer read is already offered
  assign req_kind = lock_q ? lock_kind_q : (c_req_valid ? KindColidx : KindRowptr);
  assign rd_req_valid_o = (c_req_valid || r_req_valid) && order_ready;
  assign rd_req_o = '{
          addr: {((req_kind == KindColidx) ? c_first_beat_q : r_next_beat_q), 6'd0},
          len: 2'd0
      };
  assign req_fire = rd_req_valid_o && rd_req_ready_i;

  irz_fifo #(
      .T    (kind_e),
      .Depth(OrderDepth)
  ) u_order (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (kill_i || start_i),
      .in_valid_i (req_fire),
      .in_ready_o (order_ready),
      .in_data_i  (req_kind),
      .out_valid_o(order_valid),
      .out_ready_i(rsp_fire),
      .out_data_o (order_head),
      .count_o    (order_count)
  );

  // response routing
  assign rh_beat = rh_active_q && (rh_need_q != '0);
  assign ch_beat = ch_active_q && (ch_need_q != '0);
  assign rd_rsp_ready_o = kill_i || halted_q ||
      (order_valid && ((order_head == KindRowptr) ? rh_beat : ch_beat));
  assign rsp_fire = rd_rsp_valid_i && rd_rsp_ready_o && !kill_i && !halted_q;

  // row pointer checks
  assign rh_eval = rh_active_q && (rh_need_q == '0) && !halted_q;
  assign rrec_pop = rrec_valid && !rh_active_q;
  assign rh_pos = rh_q.addr[3+:EntryPosW];
  assign e_bad_first = (e_k_q == '0) && (e_entry_q != '0);
  assign e_bad_last = (e_k_q == cmd_i.kb - 1'b1) && (e_next_q != cmd_i.desc.b_nnz);
  assign e_bad_order = e_next_q < e_entry_q;
  assign e_bad_nnz = e_next_q > cmd_i.desc.b_nnz;
  assign e_bad = e_bad_first || e_bad_last || e_bad_order || e_bad_nnz;
  assign crec_push = e_valid_q && !e_bad && !halted_q;
  assign crec_in = '{
          b_first: pos_t'(e_entry_q),
          b_count: pos_t'(e_next_q - e_entry_q),
          b_last: pos_t'(e_next_q - 1'b1)
      };

  // first and last index, clamped into the block columns of B
  assign ch_eval = ch_active_q && (ch_need_q == '0) && !halted_q;
  assign ctag_pop = ctag_valid && !ch_active_q;
  assign f_first = (f_first_raw_q >= 32'(cmd_i.nb)) ? col_t'(cmd_i.nb - 1'b1) : col_t'(f_first_raw_q);
  assign f_last = (f_last_raw_q >= 32'(cmd_i.nb)) ? col_t'(cmd_i.nb - 1'b1) : col_t'(f_last_raw_q);

  irz_fifo_ram #(
      .T    (brow_t),
      .Depth(FillDepth)
  ) u_fill (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .flush_i(kill_i || start_i),
      .in_valid_i(f_valid_q),
      .in_ready_o(fill_in_ready),
      .in_data_i(
      '{
          b_first: f_first_q,
          b_count: f_count_q,
          first_col: f_first,
          last_col: (f_last < f_first) ? f_first : f_last
      }
      ),
      .out_valid_o(fill_valid_o),
      .out_ready_i(fill_ready_i),
      .out_data_o(fill_o),
      .count_o(fill_count)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      halted_q <= 1'b0;
      err_valid_q <= 1'b0;
      err_q <= '{code: StatusOk, addr: '0};
      lock_q <= 1'b0;
      lock_kind_q <= KindRowptr;
      m1_valid_q <= 1'b0;
      r_last_valid_q <= 1'b0;
      r_pending_q <= '0;
      reserved_q <= '0;
      c1_valid_q <= 1'b0;
      c_last_valid_q <= 1'b0;
      c_pending_q <= '0;
      rh_active_q <= 1'b0;
      rh_need_q <= '0;
      e_valid_q <= 1'b0;
      ch_active_q <= 1'b0;
      ch_need_q <= '0;
      f_valid_q <= 1'b0;
    end else if (kill_i || start_i) begin
      halted_q <= 1'b0;
      err_valid_q <= 1'b0;
      lock_q <= 1'b0;
      m1_valid_q <= 1'b0;
      r_last_valid_q <= 1'b0;
      r_pending_q <= '0;
      reserved_q <= '0;
      c1_valid_q <= 1'b0;
      c_last_valid_q <= 1'b0;
      c_pending_q <= '0;
      rh_active_q <= 1'b0;
      rh_need_q <= '0;
      e_valid_q <= 1'b0;
      ch_active_q <= 1'b0;
      ch_need_q <= '0;
      f_valid_q <= 1'b0;
    end else begin
      err_valid_q <= 1'b0;
      lock_q <= rd_req_valid_o && !rd_req_ready_i;
      lock_kind_q <= req_kind;
      reserved_q <= reserved_q + ReserveW'(m1_take) - ReserveW'(crec_pop);

      // stop on a read error, which the read engine reports
      if (rd_rsp_valid_i && rd_rsp_ready_o && !kill_i && rd_rsp_i.err) begin
        halted_q <= 1'b1;
      end

      if (miss_valid_i && miss_ready_o) begin
        m1_valid_q <= 1'b1;
      end else if (m1_take) begin
        m1_valid_q <= 1'b0;
      end

      // row pointer requests
      if (m1_take) begin
        r_pending_q <= m1_beats;
        r_last_valid_q <= 1'b1;
        r_last_beat_q <= m1_straddle ? m1_beat + 1'b1 : m1_beat;
      end else if (req_fire && (req_kind == KindRowptr)) begin
        r_pending_q <= r_pending_q - 1'b1;
      end

      // index requests
      if (crec_pop) begin
        c1_valid_q <= 1'b1;
      end else if (c1_go) begin
        c1_valid_q <= 1'b0;
      end
      if (c1_go) begin
        c_pending_q <= c1_beats;
        if (c1_count_q != '0) begin
          c_last_valid_q <= 1'b1;
          c_last_beat_q  <= c1_last_beat;
        end
      end else if (req_fire && (req_kind == KindColidx)) begin
        c_pending_q <= c_pending_q - 1'b1;
      end

      // row pointer responses
      if (rrec_pop) begin
        rh_active_q <= 1'b1;
        rh_need_q   <= rrec_head.new_beats;
      end else if (rh_eval) begin
        rh_active_q <= 1'b0;
      end else if (rsp_fire && (order_head == KindRowptr)) begin
        rh_need_q <= rh_need_q - 1'b1;
      end
      e_valid_q <= rh_eval;
      if (e_valid_q && e_bad && !halted_q) begin
        halted_q <= 1'b1;
        err_valid_q <= 1'b1;
        err_q <= '{code: StatusBadRowptr, addr: e_bad_first ? e_addr_q : e_addr_q + 64'd8};
      end

      // index responses
      if (ctag_pop) begin
        ch_active_q <= 1'b1;
        ch_need_q   <= ctag_head.new_beats;
      end else if (ch_eval) begin
        ch_active_q <= 1'b0;
      end else if (rsp_fire && (order_head == KindColidx)) begin
        ch_need_q <= ch_need_q - 1'b1;
      end
      f_valid_q <= ch_eval;
    end
  end

  // payload registers
  always_ff @(posedge clk_i) begin
    if (miss_valid_i && miss_ready_o) begin
      m1_k_q <= miss_k_i;
      m1_addr_q <= cmd_i.desc.b_rowptr + {31'd0, miss_k_i, 3'd0};
    end
    if (m1_take) begin
      r_next_beat_q <= m1_reuse ? m1_beat + 1'b1 : m1_beat;
    end else if (req_fire && (req_kind == KindRowptr)) begin
      r_next_beat_q <= r_next_beat_q + 1'b1;
    end

    if (crec_pop) begin
      c1_first_q <= crec_head.b_first;
      c1_count_q <= crec_head.b_count;
      c1_first_addr_q <= cmd_i.desc.b_colidx + {29'd0, crec_head.b_first, 2'd0};
      c1_last_addr_q <= cmd_i.desc.b_colidx + {29'd0, crec_head.b_last, 2'd0};
    end
    if (c1_go) begin
      c_first_beat_q <= (c_last_valid_q && (c_last_beat_q == c1_first_beat)) ? c1_last_beat :
          c1_first_beat;
      c_second_beat_q <= c1_last_beat;
    end else if (req_fire && (req_kind == KindColidx)) begin
      c_first_beat_q <= c_second_beat_q;
    end

    if (rrec_pop) begin
      rh_q <= rrec_head;
    end
    if (rsp_fire && (order_head == KindRowptr)) begin
      r_older_last_q <= r_hold_q[64*(EntriesPerBeat-1)+:64];
      r_hold_q <= rd_rsp_i.data;
    end
    if (rh_eval) begin
      e_k_q <= rh_q.k;
      e_addr_q <= rh_q.addr;
      e_entry_q <= (rh_pos == EntryPosW'(EntriesPerBeat - 1)) ? r_older_last_q :
          r_hold_q[64*rh_pos+:64];
      e_next_q <= (rh_pos == EntryPosW'(EntriesPerBeat - 1)) ? r_hold_q[63:0] :
          r_hold_q[64*(32'(rh_pos)+1)+:64];
    end

    if (ctag_pop) begin
      ch_q <= ctag_head;
    end
    if (rsp_fire && (order_head == KindColidx)) begin
      c_older_q <= c_hold_q;
      c_hold_q  <= rd_rsp_i.data;
    end
    if (ch_eval) begin
      f_first_q <= ch_q.b_first;
      f_count_q <= ch_q.b_count;
      f_first_raw_q <= ch_q.first_in_older ? c_older_q[32*ch_q.first_word+:32] :
          c_hold_q[32*ch_q.first_word+:32];
      f_last_raw_q <= c_hold_q[32*ch_q.last_word+:32];
    end
  end

  assign err_valid_o = err_valid_q;
  assign err_o = err_q;
  assign busy_o = m1_valid_q || (r_pending_q != '0) || (rrec_count != '0) || (crec_count != '0) || c1_valid_q ||
      (c_pending_q != '0) || (ctag_count != '0) || order_valid || rh_active_q || e_valid_q ||
      ch_active_q || f_valid_q || (fill_count != '0) || err_valid_q;

`ifndef SYNTHESIS
  property p_req_hold;
    @(posedge clk_i) disable iff (!rst_ni || kill_i)
    rd_req_valid_o && !rd_req_ready_i |=> rd_req_valid_o && $stable(
        rd_req_o
    );
  endproperty
  assert property (p_req_hold);

  property p_rsp_expected;
    @(posedge clk_i) disable iff (!rst_ni || kill_i) rd_rsp_valid_i |-> order_valid;
  endproperty
  assert property (p_rsp_expected);

  property p_single_beat;
    @(posedge clk_i) disable iff (!rst_ni || kill_i) rsp_fire |-> rd_rsp_i.last;
  endproperty
  assert property (p_single_beat);

  property p_record_room;
    @(posedge clk_i) disable iff (!rst_ni) crec_push |-> crec_in_ready;
  endproperty
  assert property (p_record_room);

  property p_fill_room;
    @(posedge clk_i) disable iff (!rst_ni) f_valid_q |-> fill_in_ready;
  endproperty
  assert property (p_fill_room);

  property p_reserve_bound;
    @(posedge clk_i) disable iff (!rst_ni) 32'(reserved_q) <= RecordDepth;
  endproperty
  assert property (p_reserve_bound);
`endif

endmodule
