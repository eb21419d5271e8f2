module irz_gemm_scan_idx (
    input  logic                         clk_i,
    input  logic                         rst_ni,
    input  logic                         start_i,
    input  logic                         kill_i,
    output logic                         busy_o,
    input  logic                         req_valid_i,
    output logic                         req_ready_o,
    input  irz_gemm_scan_pkg::idx_req_t  req_i,
    output logic                         rd_req_valid_o,
    input  logic                         rd_req_ready_i,
    output irz_pkg::irz_rd_req_t         rd_req_o,
    input  logic                         rd_rsp_valid_i,
    output logic                         rd_rsp_ready_o,
    input  irz_pkg::irz_rd_rsp_t         rd_rsp_i,
    output logic                         beat_valid_o,
    input  logic                         beat_ready_i,
    output irz_gemm_scan_pkg::idx_beat_t beat_o
);

  import irz_pkg::*;
  import irz_gemm_scan_pkg::*;

  localparam int unsigned TagDepth = 32;
  localparam int unsigned OutDepth = 2;

  logic                              halted_q;
  logic                              tag_in_ready;
  logic                              tag_valid;
  // the burst length is only needed by the read engine
  /* verilator lint_off UNUSEDSIGNAL */
  idx_req_t                          tag_head;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                              tag_pop;
  logic     [                   1:0] beat_index_q;
  logic     [         IdxCountW-1:0] done_q;
  logic     [           IdxPosW-1:0] beat_lo;
  logic     [         IdxCountW-1:0] beat_room;
  logic     [         IdxCountW-1:0] remaining;
  logic     [         IdxCountW-1:0] beat_take;
  logic                              out_ready;
  logic                              rsp_fire;
  /* verilator lint_off UNUSEDSIGNAL */
  logic     [$clog2(TagDepth+1)-1:0] tag_count;
  logic     [$clog2(OutDepth+1)-1:0] out_count;
  /* verilator lint_on UNUSEDSIGNAL */

  // requests pass straight through while the tag queue has room
  assign rd_req_valid_o = req_valid_i && tag_in_ready;
  assign req_ready_o = rd_req_ready_i && tag_in_ready;
  assign rd_req_o = '{addr: req_i.addr, len: req_i.len};

  irz_fifo_ram #(
      .T    (idx_req_t),
      .Depth(TagDepth)
  ) u_tags (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (kill_i || start_i),
      .in_valid_i (req_valid_i && req_ready_o),
      .in_ready_o (tag_in_ready),
      .in_data_i  (req_i),
      .out_valid_o(tag_valid),
      .out_ready_i(tag_pop),
      .out_data_o (tag_head),
      .count_o    (tag_count)
  );

  // indices of each beat
  assign beat_lo = (beat_index_q == 2'd0) ? tag_head.first_pos : '0;
  assign beat_room = IdxCountW'(IdxPerBeat) - IdxCountW'(beat_lo);
  assign remaining = tag_head.count - done_q;
  assign beat_take = (remaining < beat_room) ? remaining : beat_room;
  assign rd_rsp_ready_o = kill_i || halted_q || out_ready;
  assign rsp_fire = rd_rsp_valid_i && rd_rsp_ready_o && !kill_i && !halted_q;
  assign tag_pop = rsp_fire && rd_rsp_i.last;

  irz_fifo #(
      .T    (idx_beat_t),
      .Depth(OutDepth)
  ) u_out (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .flush_i(kill_i || start_i),
      .in_valid_i(rsp_fire && !rd_rsp_i.err),
      .in_ready_o(out_ready),
      .in_data_i(
      '{
          index: rd_rsp_i.data,
          first_pos: beat_lo,
          last_pos: IdxPosW'(beat_lo + IdxPosW'(beat_take - 1'b1)),
          addr: tag_head.addr + {56'd0, beat_index_q, 6'd0}
      }
      ),
      .out_valid_o(beat_valid_o),
      .out_ready_i(beat_ready_i),
      .out_data_o(beat_o),
      .count_o(out_count)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      halted_q <= 1'b0;
      beat_index_q <= '0;
      done_q <= '0;
    end else if (kill_i || start_i) begin
      halted_q <= 1'b0;
      beat_index_q <= '0;
      done_q <= '0;
    end else if (rsp_fire) begin
      // stop on a read error, which the read engine reports
      if (rd_rsp_i.err) begin
        halted_q <= 1'b1;
      end
      beat_index_q <= rd_rsp_i.last ? 2'd0 : beat_index_q + 2'd1;
      done_q <= rd_rsp_i.last ? '0 : done_q + beat_take;
    end
  end

  assign busy_o = halted_q || (tag_count != '0) || beat_valid_o;

`ifndef SYNTHESIS
  property p_rd_req_hold;
    @(posedge clk_i) disable iff (!rst_ni || kill_i)
    rd_req_valid_o && !rd_req_ready_i |=> rd_req_valid_o && $stable(
        rd_req_o
    );
  endproperty
  assert property (p_rd_req_hold);

  property p_rsp_has_tag;
    @(posedge clk_i) disable iff (!rst_ni || kill_i) rsp_fire |-> tag_valid;
  endproperty
  assert property (p_rsp_has_tag);

  property p_take_positive;
    @(posedge clk_i) disable iff (!rst_ni || kill_i) rsp_fire |-> beat_take != '0;
  endproperty
  assert property (p_take_positive);

  property p_last_ends_tag;
    @(posedge clk_i) disable iff (!rst_ni || kill_i)
    rsp_fire && rd_rsp_i.last |-> beat_take == remaining;
  endproperty
  assert property (p_last_ends_tag);
`endif

endmodule
