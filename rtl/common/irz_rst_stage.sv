module irz_rst_stage #(
    parameter int unsigned Stages = irz_pkg::UnitResetStages
) (
    input  logic clk_i,
    input  logic rst_ni,
    output logic rst_no
);

  logic [Stages-1:0] stage_q;

  // asserted at once, released after Stages edges
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stage_q <= '0;
    end else begin
      stage_q <= (stage_q << 1) | Stages'(1);
    end
  end

  assign rst_no = stage_q[Stages-1];

`ifndef SYNTHESIS
  if (Stages == 0) begin : gen_stage_check
    $error("irz_rst_stage: at least one stage");
  end

  property p_low_in_reset;
    @(posedge clk_i) !rst_ni |-> !rst_no;
  endproperty
  assert property (p_low_in_reset);

  property p_release_after_stages;
    @(posedge clk_i) $rose(
        rst_no
    ) |-> $past(
        rst_ni, Stages
    );
  endproperty
  assert property (p_release_after_stages);
`endif

endmodule
