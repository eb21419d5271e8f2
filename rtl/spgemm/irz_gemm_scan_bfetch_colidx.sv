module irz_gemm_scan_bfetch_colidx (
    input  logic                          clk_i,
    input  logic                          rst_ni,
    input  logic                          flush_i,
    input  logic                          halted_i,
    input  irz_pkg::axi_addr_t            b_colidx_i,
    input  logic                          crec_valid_i,
    input  irz_gemm_scan_pkg::crec_t      crec_i,
    output logic                          crec_pop_o,
    output logic                          req_valid_o,
    output irz_gemm_scan_pkg::beat_addr_t req_beat_o,
    input  logic                          req_fire_i,
    output logic                          ctag_valid_o,
    input  logic                          ctag_ready_i,
    output irz_gemm_scan_pkg::ctag_t      ctag_o,
    output logic                          busy_o
);

  import irz_pkg::*;
  import irz_gemm_scan_pkg::*;

  logic                                   crec_in_ready;
  logic                                   crec_valid;
  crec_t                                  crec_head;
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
  /* verilator lint_off UNUSEDSIGNAL */
  logic       [$clog2(RecordDepth+1)-1:0] crec_count;
  /* verilator lint_on UNUSEDSIGNAL */

  // index reads of first and last block, reusing the last beat read
  assign c1_first_beat = c1_first_addr_q[AxiAddrW-1:6];
  assign c1_last_beat = c1_last_addr_q[AxiAddrW-1:6];
  assign c1_beats = (c1_count_q == '0) ? 2'd0 :
      2'(!(c_last_valid_q && (c_last_beat_q == c1_first_beat))) +
      2'(c1_first_beat != c1_last_beat);
  assign ctag_valid_o = c1_valid_q && !halted_i && (c_pending_q == '0);
  assign c1_go = ctag_valid_o && ctag_ready_i;
  assign crec_pop_o = crec_valid && (!c1_valid_q || c1_go);

  irz_fifo_ram #(
      .T    (crec_t),
      .Depth(RecordDepth)
  ) u_crec (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (flush_i),
      .in_valid_i (crec_valid_i),
      .in_ready_o (crec_in_ready),
      .in_data_i  (crec_i),
      .out_valid_o(crec_valid),
      .out_ready_i(crec_pop_o),
      .out_data_o (crec_head),
      .count_o    (crec_count)
  );

  assign ctag_o = '{
          b_first: c1_first_q,
          b_count: c1_count_q,
          new_beats: c1_beats,
          first_word: c1_first_addr_q[2+:WordPosW],
          last_word: c1_last_addr_q[2+:WordPosW],
          first_in_older: c1_first_beat != c1_last_beat
      };

  assign req_valid_o = (c_pending_q != '0);
  assign req_beat_o = c_first_beat_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      c1_valid_q <= 1'b0;
      c_last_valid_q <= 1'b0;
      c_pending_q <= '0;
    end else if (flush_i) begin
      c1_valid_q <= 1'b0;
      c_last_valid_q <= 1'b0;
      c_pending_q <= '0;
    end else begin
      if (crec_pop_o) begin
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
      end else if (req_fire_i) begin
        c_pending_q <= c_pending_q - 1'b1;
      end
    end
  end

  // payload registers
  always_ff @(posedge clk_i) begin
    if (crec_pop_o) begin
      c1_first_q <= crec_head.b_first;
      c1_count_q <= crec_head.b_count;
      c1_first_addr_q <= b_colidx_i + {29'd0, crec_head.b_first, 2'd0};
      c1_last_addr_q <= b_colidx_i + {29'd0, crec_head.b_last, 2'd0};
    end
    if (c1_go) begin
      c_first_beat_q <= (c_last_valid_q && (c_last_beat_q == c1_first_beat)) ? c1_last_beat :
          c1_first_beat;
      c_second_beat_q <= c1_last_beat;
    end else if (req_fire_i) begin
      c_first_beat_q <= c_second_beat_q;
    end
  end

  assign busy_o = (crec_count != '0) || c1_valid_q || (c_pending_q != '0);

`ifndef SYNTHESIS
  property p_record_room;
    @(posedge clk_i) disable iff (!rst_ni) crec_valid_i |-> crec_in_ready;
  endproperty
  assert property (p_record_room);
`endif

endmodule
