module irz_wrr_arb #(
    parameter int unsigned N = 16,
    parameter int unsigned WeightW = 4,
    localparam int unsigned IdxW = $clog2(N)
) (
    input  logic                         clk_i,
    input  logic                         rst_ni,
    input  logic [   N-1:0]              req_i,
    input  logic [   N-1:0][WeightW-1:0] weight_i,
    output logic                         grant_valid_o,
    output logic [IdxW-1:0]              grant_idx_o,
    input  logic                         advance_i
);

  if (N < 2) begin : gen_n_check
    $error("irz_wrr_arb: N must be at least 2");
  end
  if (WeightW < 1) begin : gen_weight_check
    $error("irz_wrr_arb: WeightW must be at least 1");
  end

  logic [   IdxW-1:0] last_q;
  logic [WeightW-1:0] run_q;
  logic [      N-1:0] after_last;
  logic [      N-1:0] req_after;
  logic [      N-1:0] candidates;
  logic [      N-1:0] next_onehot;
  logic [   IdxW-1:0] next_idx;
  logic [WeightW-1:0] last_weight;
  logic               stay;

  // stay on the last queue while its turn lasts
  assign last_weight = (weight_i[last_q] == '0) ? WeightW'(1) : weight_i[last_q];
  assign stay = req_i[last_q] && (run_q < last_weight);

  // otherwise the first requester after it, wrapping round to itself
  always_comb begin
    after_last = '0;
    for (int i = 0; i < N; i++) begin
      after_last[i] = (IdxW'(i) > last_q);
    end
  end

  assign req_after   = req_i & after_last;
  assign candidates  = (|req_after) ? req_after : req_i;
  assign next_onehot = candidates & (~candidates + 1'b1);

  always_comb begin
    next_idx = '0;
    for (int i = 0; i < N; i++) begin
      if (next_onehot[i]) begin
        next_idx = next_idx | IdxW'(i);
      end
    end
  end

  assign grant_valid_o = |req_i;
  assign grant_idx_o   = stay ? last_q : next_idx;

  // turn state; the saturated run makes the first search start at 0
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      last_q <= IdxW'(N - 1);
      run_q  <= '1;
    end else if (advance_i && grant_valid_o) begin
      if (stay) begin
        run_q <= run_q + 1'b1;
      end else begin
        last_q <= next_idx;
        run_q  <= WeightW'(1);
      end
    end
  end

`ifndef SYNTHESIS
  property p_grant_to_requester;
    @(posedge clk_i) disable iff (!rst_ni) grant_valid_o |-> req_i[grant_idx_o];
  endproperty
  assert property (p_grant_to_requester);

  property p_grant_when_requested;
    @(posedge clk_i) disable iff (!rst_ni) grant_valid_o == (|req_i);
  endproperty
  assert property (p_grant_when_requested);

  if (2 ** IdxW != N) begin : gen_range_check
    property p_last_in_range;
      @(posedge clk_i) disable iff (!rst_ni) last_q <= IdxW'(N - 1);
    endproperty
    assert property (p_last_in_range);
  end

  property p_run_nonzero;
    @(posedge clk_i) disable iff (!rst_ni) run_q != '0;
  endproperty
  assert property (p_run_nonzero);
`endif

endmodule
