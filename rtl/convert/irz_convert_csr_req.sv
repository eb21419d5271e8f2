module irz_convert_csr_req #(
    parameter int unsigned BufBeats = 64,
    parameter int unsigned BeatsW   = 36
) (
    input  logic                              clk_i,
    input  logic                              rst_ni,
    input  logic                              clear_i,
    input  logic                              halt_i,
    input  logic                              pass_valid_i,
    output logic                              pass_ready_o,
    // beat aligned
    /* verilator lint_off UNUSEDSIGNAL */
    input  irz_pkg::axi_addr_t                pass_addr_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                 [BeatsW-1:0] pass_beats_i,
    input  logic                              pass_stride_i,
    output logic                              req_valid_o,
    input  logic                              req_ready_i,
    output irz_pkg::irz_rd_req_t              req_o,
    input  logic                              pop_i,
    output logic                              busy_o
);

  import irz_pkg::*;

  localparam int unsigned CreditW = $clog2(BufBeats + 1);
  localparam int unsigned BeatShift = $clog2(BeatBytes);

  typedef logic [AxiAddrW-1:BeatShift] beat_addr_t;

  logic                     active_q;
  beat_addr_t               cur_beat_q;
  logic       [ BeatsW-1:0] left_q;
  logic                     stride_q;
  logic       [CreditW-1:0] used_q;

  logic                     src_valid;
  beat_addr_t               src_beat;
  logic       [ BeatsW-1:0] src_left;
  logic                     src_stride;
  logic                     src_empty;
  logic       [        1:0] to_granule;
  logic       [        2:0] burst_beats;
  logic       [ BeatsW-1:0] remaining;
  logic                     credit_ok;
  logic                     fire;

  // current pass, or the next one straight from the queue
  assign src_valid  = active_q || pass_valid_i;
  assign src_beat   = active_q ? cur_beat_q : pass_addr_i[AxiAddrW-1:BeatShift];
  assign src_left   = active_q ? left_q : pass_beats_i;
  assign src_stride = active_q ? stride_q : pass_stride_i;
  assign src_empty  = !active_q && (pass_beats_i == '0);

  // one beat per request in stride mode, else up to the granule end
  assign to_granule = 2'd3 - src_beat[7:6];
  always_comb begin
    if (src_stride || (src_left == BeatsW'(1))) begin
      burst_beats = 3'd1;
    end else if (src_left < BeatsW'(to_granule) + BeatsW'(1)) begin
      burst_beats = 3'(src_left);
    end else begin
      burst_beats = 3'(to_granule) + 3'd1;
    end
  end
  assign remaining = src_left - BeatsW'(burst_beats);

  assign credit_ok = (CreditW'(used_q) + CreditW'(burst_beats)) <= CreditW'(BufBeats);
  assign req_valid_o = src_valid && !src_empty && !halt_i && credit_ok;
  assign req_o = '{addr: {src_beat, BeatShift'(0)}, len: 2'(burst_beats - 3'd1)};
  assign fire = req_valid_o && req_ready_i;

  assign pass_ready_o = !active_q && pass_valid_i && (src_empty || fire);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      active_q <= 1'b0;
      used_q   <= '0;
    end else if (clear_i) begin
      active_q <= 1'b0;
      used_q   <= '0;
    end else begin
      if (fire) begin
        active_q <= (remaining != '0);
      end
      used_q <= used_q + (fire ? CreditW'(burst_beats) : '0) - CreditW'(pop_i);
    end
  end

  always_ff @(posedge clk_i) begin
    if (fire) begin
      cur_beat_q <= src_beat + (src_stride ? beat_addr_t'(2) : beat_addr_t'(burst_beats));
      left_q     <= remaining;
      stride_q   <= src_stride;
    end
  end

  assign busy_o = active_q || (used_q != '0);

`ifndef SYNTHESIS
  credit_bound_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) used_q <= CreditW'(BufBeats));
  pop_has_credit_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni || clear_i) pop_i |-> used_q != '0);
  burst_in_granule_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      req_valid_o |-> (32'(req_o.addr[7:6]) + 32'(req_o.len)) < 32'd4);
  burst_within_pass_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      req_valid_o |-> BeatsW'(burst_beats) <= src_left);
`endif

endmodule
