module irz_rr_arb #(
    parameter int unsigned N = 4,
    localparam int unsigned IdxW = $clog2(N)
) (
    input  logic            clk_i,
    input  logic            rst_ni,
    input  logic [   N-1:0] req_i,
    output logic [   N-1:0] grant_o,
    output logic [IdxW-1:0] grant_idx_o,
    input  logic            advance_i
);

  if (N < 2) begin : gen_n_check
    $error("irz_rr_arb: N must be at least 2");
  end

  // bit i set when requester i comes after the last grant
  logic [N-1:0] after_last_q;
  logic [N-1:0] after_last_d;
  logic [N-1:0] req_after;
  logic [N-1:0] candidates;

  assign req_after = req_i & after_last_q;
  assign candidates = (|req_after) ? req_after : req_i;
  assign grant_o = candidates & (~candidates + 1'b1);

  always_comb begin
    grant_idx_o = '0;
    for (int i = 0; i < N; i++) begin
      if (grant_o[i]) begin
        grant_idx_o = grant_idx_o | IdxW'(i);
      end
    end
  end

  always_comb begin
    after_last_d = '0;
    for (int i = 0; i < N; i++) begin
      after_last_d[i] = (IdxW'(i) > grant_idx_o);
    end
  end

  // pointer starts past N-1, so the first search begins at 0
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      after_last_q <= '0;
    end else if (advance_i && (|req_i)) begin
      after_last_q <= after_last_d;
    end
  end

`ifndef SYNTHESIS
  property p_grant_onehot;
    @(posedge clk_i) disable iff (!rst_ni) $onehot0(
        grant_o
    );
  endproperty
  assert property (p_grant_onehot);

  property p_grant_to_requester;
    @(posedge clk_i) disable iff (!rst_ni) (grant_o & ~req_i) == '0;
  endproperty
  assert property (p_grant_to_requester);

  property p_grant_when_requested;
    @(posedge clk_i) disable iff (!rst_ni) (|req_i) |-> (|grant_o);
  endproperty
  assert property (p_grant_when_requested);

  property p_grant_index;
    @(posedge clk_i) disable iff (!rst_ni) (|grant_o) |-> grant_o[grant_idx_o];
  endproperty
  assert property (p_grant_index);

`endif

endmodule
