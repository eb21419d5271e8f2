module irz_gemm_scan_bfetch_rowptr (
    input  logic                                 clk_i,
    input  logic                                 rst_ni,
    input  logic                                 flush_i,
    input  logic                                 halted_i,
    input  irz_pkg::axi_addr_t                   b_rowptr_i,
    input  logic                          [63:0] b_nnz_i,
    input  irz_gemm_scan_pkg::col_t              kb_last_i,
    input  logic                                 miss_valid_i,
    output logic                                 miss_ready_o,
    input  irz_gemm_scan_pkg::col_t              miss_k_i,
    output logic                                 req_valid_o,
    output irz_gemm_scan_pkg::beat_addr_t        req_beat_o,
    input  logic                                 req_fire_i,
    output logic                                 rsp_ready_o,
    input  logic                                 rsp_fire_i,
    input  irz_pkg::axi_data_t                   rsp_data_i,
    output logic                                 crec_valid_o,
    output irz_gemm_scan_pkg::crec_t             crec_o,
    input  logic                                 crec_pop_i,
    output logic                                 bad_o,
    output irz_pkg::axi_addr_t                   bad_addr_o,
    output logic                                 busy_o
);

  import irz_pkg::*;
  import irz_gemm_scan_pkg::*;

  localparam int unsigned ReserveW = $clog2(RecordDepth + 1);
  localparam int unsigned EntriesPerBeat = BeatBytes / 8;
  localparam int unsigned EntryPosW = $clog2(EntriesPerBeat);

  // row pointer read of one missed row
  typedef struct packed {
    col_t       k;
    axi_addr_t  addr;
    logic [1:0] new_beats;
  } rrec_t;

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

  // row pointer responses
  logic                                   rh_active_q;
  /* verilator lint_off UNUSEDSIGNAL */
  rrec_t                                  rh_q;
  /* verilator lint_on UNUSEDSIGNAL */
  logic       [                      1:0] rh_need_q;
  logic       [          BeatBytes*8-1:0] r_hold_q;
  logic       [                     63:0] r_older_last_q;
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
  /* verilator lint_off UNUSEDSIGNAL */
  logic       [$clog2(RecordDepth+1)-1:0] rrec_count;
  /* verilator lint_on UNUSEDSIGNAL */

  // row pointer entries k and k + 1, reusing the last beat read
  assign m1_beat = m1_addr_q[AxiAddrW-1:6];
  assign m1_straddle = (m1_addr_q[5:3] == EntryPosW'(EntriesPerBeat - 1));
  assign m1_reuse = r_last_valid_q && (r_last_beat_q == m1_beat);
  assign m1_beats = 2'(!m1_reuse) + 2'(m1_straddle);
  assign m1_take = m1_valid_q && !halted_i && (r_pending_q == '0) && rrec_ready &&
      (32'(reserved_q) < RecordDepth);
  assign miss_ready_o = !m1_valid_q || m1_take;

  irz_fifo_ram #(
      .T    (rrec_t),
      .Depth(RecordDepth)
  ) u_rrec (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (flush_i),
      .in_valid_i (m1_take),
      .in_ready_o (rrec_ready),
      .in_data_i  ('{k: m1_k_q, addr: m1_addr_q, new_beats: m1_beats}),
      .out_valid_o(rrec_valid),
      .out_ready_i(rrec_pop),
      .out_data_o (rrec_head),
      .count_o    (rrec_count)
  );

  assign req_valid_o = (r_pending_q != '0);
  assign req_beat_o = r_next_beat_q;
  assign rsp_ready_o = rh_active_q && (rh_need_q != '0);

  // row pointer checks
  assign rh_eval = rh_active_q && (rh_need_q == '0) && !halted_i;
  assign rrec_pop = rrec_valid && !rh_active_q;
  assign rh_pos = rh_q.addr[3+:EntryPosW];
  assign e_bad_first = (e_k_q == '0) && (e_entry_q != '0);
  assign e_bad_last = (e_k_q == kb_last_i) && (e_next_q != b_nnz_i);
  assign e_bad_order = e_next_q < e_entry_q;
  assign e_bad_nnz = e_next_q > b_nnz_i;
  assign e_bad = e_bad_first || e_bad_last || e_bad_order || e_bad_nnz;
  assign crec_valid_o = e_valid_q && !e_bad && !halted_i;
  assign crec_o = '{
          b_first: pos_t'(e_entry_q),
          b_count: pos_t'(e_next_q - e_entry_q),
          b_last: pos_t'(e_next_q - 1'b1)
      };
  assign bad_o = e_valid_q && e_bad;
  assign bad_addr_o = e_bad_first ? e_addr_q : e_addr_q + 64'd8;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      m1_valid_q <= 1'b0;
      r_last_valid_q <= 1'b0;
      r_pending_q <= '0;
      reserved_q <= '0;
      rh_active_q <= 1'b0;
      rh_need_q <= '0;
      e_valid_q <= 1'b0;
    end else if (flush_i) begin
      m1_valid_q <= 1'b0;
      r_last_valid_q <= 1'b0;
      r_pending_q <= '0;
      reserved_q <= '0;
      rh_active_q <= 1'b0;
      rh_need_q <= '0;
      e_valid_q <= 1'b0;
    end else begin
      reserved_q <= reserved_q + ReserveW'(m1_take) - ReserveW'(crec_pop_i);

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
      end else if (req_fire_i) begin
        r_pending_q <= r_pending_q - 1'b1;
      end

      // row pointer responses
      if (rrec_pop) begin
        rh_active_q <= 1'b1;
        rh_need_q   <= rrec_head.new_beats;
      end else if (rh_eval) begin
        rh_active_q <= 1'b0;
      end else if (rsp_fire_i) begin
        rh_need_q <= rh_need_q - 1'b1;
      end
      e_valid_q <= rh_eval;
    end
  end

  // payload registers
  always_ff @(posedge clk_i) begin
    if (miss_valid_i && miss_ready_o) begin
      m1_k_q <= miss_k_i;
      m1_addr_q <= b_rowptr_i + {31'd0, miss_k_i, 3'd0};
    end
    if (m1_take) begin
      r_next_beat_q <= m1_reuse ? m1_beat + 1'b1 : m1_beat;
    end else if (req_fire_i) begin
      r_next_beat_q <= r_next_beat_q + 1'b1;
    end

    if (rrec_pop) begin
      rh_q <= rrec_head;
    end
    if (rsp_fire_i) begin
      r_older_last_q <= r_hold_q[64*(EntriesPerBeat-1)+:64];
      r_hold_q <= rsp_data_i;
    end
    if (rh_eval) begin
      e_k_q <= rh_q.k;
      e_addr_q <= rh_q.addr;
      e_entry_q <= (rh_pos == EntryPosW'(EntriesPerBeat - 1)) ? r_older_last_q :
          r_hold_q[64*rh_pos+:64];
      e_next_q <= (rh_pos == EntryPosW'(EntriesPerBeat - 1)) ? r_hold_q[63:0] :
          r_hold_q[64*(32'(rh_pos)+1)+:64];
    end
  end

  assign busy_o = m1_valid_q || (r_pending_q != '0) || (rrec_count != '0) || rh_active_q ||
      e_valid_q;

`ifndef SYNTHESIS
  property p_reserve_bound;
    @(posedge clk_i) disable iff (!rst_ni) 32'(reserved_q) <= RecordDepth;
  endproperty
  assert property (p_reserve_bound);
`endif

endmodule
