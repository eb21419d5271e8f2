module irz_gemm_scan_bfetch_fill (
    input  logic                     clk_i,
    input  logic                     rst_ni,
    input  logic                     flush_i,
    input  logic                     halted_i,
    input  irz_gemm_scan_pkg::col_t  nb_last_i,
    input  logic                     ctag_valid_i,
    output logic                     ctag_ready_o,
    input  irz_gemm_scan_pkg::ctag_t ctag_i,
    output logic                     rsp_ready_o,
    input  logic                     rsp_fire_i,
    input  irz_pkg::axi_data_t       rsp_data_i,
    output logic                     fill_valid_o,
    input  logic                     fill_ready_i,
    output irz_gemm_scan_pkg::brow_t fill_o,
    output logic                     busy_o
);

  import irz_pkg::*;
  import irz_gemm_scan_pkg::*;

  logic                              ctag_valid;
  ctag_t                             ctag_head;
  logic                              ctag_pop;
  logic                              ch_active_q;
  /* verilator lint_off UNUSEDSIGNAL */
  ctag_t                             ch_q;
  /* verilator lint_on UNUSEDSIGNAL */
  logic  [                      1:0] ch_need_q;
  logic  [          BeatBytes*8-1:0] c_hold_q;
  logic  [          BeatBytes*8-1:0] c_older_q;
  logic                              ch_eval;
  logic                              f_valid_q;
  pos_t                              f_first_q;
  pos_t                              f_count_q;
  logic  [                     31:0] f_first_raw_q;
  logic  [                     31:0] f_last_raw_q;
  col_t                              f_first;
  col_t                              f_last;
  logic                              fill_in_ready;
  /* verilator lint_off UNUSEDSIGNAL */
  logic  [  $clog2(FillDepth+1)-1:0] fill_count;
  logic  [$clog2(RecordDepth+1)-1:0] ctag_count;
  /* verilator lint_on UNUSEDSIGNAL */

  irz_fifo_ram #(
      .T    (ctag_t),
      .Depth(RecordDepth)
  ) u_ctag (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (flush_i),
      .in_valid_i (ctag_valid_i),
      .in_ready_o (ctag_ready_o),
      .in_data_i  (ctag_i),
      .out_valid_o(ctag_valid),
      .out_ready_i(ctag_pop),
      .out_data_o (ctag_head),
      .count_o    (ctag_count)
  );

  assign rsp_ready_o = ch_active_q && (ch_need_q != '0);

  // first and last index, clamped into the block columns of B
  assign ch_eval = ch_active_q && (ch_need_q == '0) && !halted_i;
  assign ctag_pop = ctag_valid && !ch_active_q;
  assign f_first = (f_first_raw_q > 32'(nb_last_i)) ? nb_last_i : col_t'(f_first_raw_q);
  assign f_last = (f_last_raw_q > 32'(nb_last_i)) ? nb_last_i : col_t'(f_last_raw_q);

  irz_fifo_ram #(
      .T    (brow_t),
      .Depth(FillDepth)
  ) u_fill (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .flush_i(flush_i),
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
      ch_active_q <= 1'b0;
      ch_need_q   <= '0;
      f_valid_q   <= 1'b0;
    end else if (flush_i) begin
      ch_active_q <= 1'b0;
      ch_need_q   <= '0;
      f_valid_q   <= 1'b0;
    end else begin
      if (ctag_pop) begin
        ch_active_q <= 1'b1;
        ch_need_q   <= ctag_head.new_beats;
      end else if (ch_eval) begin
        ch_active_q <= 1'b0;
      end else if (rsp_fire_i) begin
        ch_need_q <= ch_need_q - 1'b1;
      end
      f_valid_q <= ch_eval;
    end
  end

  // payload registers
  always_ff @(posedge clk_i) begin
    if (ctag_pop) begin
      ch_q <= ctag_head;
    end
    if (rsp_fire_i) begin
      c_older_q <= c_hold_q;
      c_hold_q  <= rsp_data_i;
    end
    if (ch_eval) begin
      f_first_q <= ch_q.b_first;
      f_count_q <= ch_q.b_count;
      f_first_raw_q <= ch_q.first_in_older ? c_older_q[32*ch_q.first_word+:32] :
          c_hold_q[32*ch_q.first_word+:32];
      f_last_raw_q <= c_hold_q[32*ch_q.last_word+:32];
    end
  end

  assign busy_o = (ctag_count != '0) || ch_active_q || f_valid_q || (fill_count != '0);

`ifndef SYNTHESIS
  property p_fill_room;
    @(posedge clk_i) disable iff (!rst_ni) f_valid_q |-> fill_in_ready;
  endproperty
  assert property (p_fill_room);
`endif

endmodule
