module irz_convert_bcsr_walk #(
    parameter  int unsigned BufBeats = 64,
    parameter  int unsigned EntryW   = 33,
    localparam int unsigned CreditW  = $clog2(BufBeats + 1)
) (
    input  logic                              clk_i,
    input  logic                              rst_ni,
    input  logic                              clear_i,
    input  logic                              halt_i,
    input  irz_pkg::axi_addr_t                base_i,
    input  logic                 [       1:0] shift_i,
    input  logic                              row_valid_i,
    output logic                              row_take_o,
    input  logic                 [EntryW-1:0] row_first_i,
    input  logic                 [EntryW-1:0] row_end_i,
    output logic                              req_valid_o,
    output irz_pkg::irz_rd_req_t              req_o,
    input  logic                              req_grant_i,
    input  logic                              beat_pop_i,
    output logic                              busy_o
);

  import irz_pkg::*;

  localparam int unsigned BeatShift = $clog2(BeatBytes);
  localparam int unsigned BeatAddrW = AxiAddrW - BeatShift;

  typedef logic [BeatAddrW-1:0] beat_addr_t;

  logic                     load_q;
  logic                     walking_q;
  axi_addr_t                base_last_q;
  beat_addr_t               start_beat_q;
  beat_addr_t               last_beat_q;
  beat_addr_t               cur_beat_q;
  beat_addr_t               span_q;
  logic       [CreditW-1:0] credit_used_q;

  logic       [        1:0] to_granule;
  logic       [        1:0] burst_len;
  logic       [        2:0] burst_beats;
  logic                     fits;
  logic                     final_burst;

  // byte offsets of the row ends
  function automatic axi_addr_t scaled(logic [EntryW-1:0] entry, logic [1:0] shift);
    return axi_addr_t'(entry) << shift;
  endfunction

  assign row_take_o = row_valid_i && !load_q && !walking_q && !halt_i;

  // bursts stop at the granule end
  assign to_granule = 2'd3 - cur_beat_q[1:0];
  assign burst_len = (span_q < beat_addr_t'(to_granule)) ? span_q[1:0] : to_granule;
  assign burst_beats = {1'b0, burst_len} + 3'd1;
  assign final_burst = (span_q == beat_addr_t'(burst_len));
  assign fits = (CreditW'(credit_used_q) + CreditW'(burst_beats)) <= CreditW'(BufBeats);

  assign req_valid_o = walking_q && !halt_i && fits;
  assign req_o = '{addr: {cur_beat_q, BeatShift'(0)}, len: burst_len};

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      load_q <= 1'b0;
      walking_q <= 1'b0;
      credit_used_q <= '0;
      span_q <= '0;
    end else if (clear_i) begin
      load_q <= 1'b0;
      walking_q <= 1'b0;
      credit_used_q <= '0;
    end else begin
      load_q <= row_take_o && (row_first_i != row_end_i);
      if (load_q) begin
        walking_q <= 1'b1;
      end else if (req_grant_i && final_burst) begin
        walking_q <= 1'b0;
      end
      credit_used_q <= credit_used_q + (req_grant_i ? CreditW'(burst_beats) : '0) -
          CreditW'(beat_pop_i);
      if (load_q) begin
        span_q <= last_beat_q - start_beat_q;
      end else if (req_grant_i) begin
        span_q <= span_q - beat_addr_t'(burst_beats);
      end
    end
  end

  // the last byte is formed from base - 1 so each stage holds one 64-bit adder
  always_ff @(posedge clk_i) begin
    base_last_q <= base_i - 64'd1;
    if (row_take_o) begin
      start_beat_q <= beat_addr_t'((base_i + scaled(row_first_i, shift_i)) >> BeatShift);
      last_beat_q  <= beat_addr_t'((base_last_q + scaled(row_end_i, shift_i)) >> BeatShift);
    end
    if (load_q) begin
      cur_beat_q <= start_beat_q;
    end else if (req_grant_i) begin
      cur_beat_q <= cur_beat_q + beat_addr_t'(burst_beats);
    end
  end

  assign busy_o = load_q || walking_q || (credit_used_q != '0);

`ifndef SYNTHESIS
  grant_needs_request_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) req_grant_i |-> req_valid_o);
  credit_bound_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) credit_used_q <= CreditW'(BufBeats));
  pop_has_credit_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni || clear_i)
      beat_pop_i |-> credit_used_q != '0);
  burst_in_granule_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      req_valid_o |-> (3'(req_o.addr[7:6]) + 3'(req_o.len)) < 3'd4);
`endif

endmodule
