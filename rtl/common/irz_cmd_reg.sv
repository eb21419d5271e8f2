module irz_cmd_reg #(
    parameter type cmd_t = irz_pkg::irz_cmd_t
) (
    input  logic clk_i,
    input  logic rst_ni,
    input  logic cmd_start_i,
    input  cmd_t cmd_i,
    input  logic kill_i,
    output logic cmd_start_o,
    output cmd_t cmd_o,
    output logic kill_o
);

  logic start_q;
  logic kill_q;
  cmd_t cmd_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      start_q <= 1'b0;
      kill_q  <= 1'b0;
    end else begin
      start_q <= cmd_start_i;
      kill_q  <= kill_i;
    end
  end

  // the command is taken with its start, so it stays stable until the next start
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cmd_q <= '0;
    end else if (cmd_start_i) begin
      cmd_q <= cmd_i;
    end
  end

  assign cmd_start_o = start_q;
  assign cmd_o = cmd_q;
  assign kill_o = kill_q;

`ifndef SYNTHESIS
  property p_start_follows;
    @(posedge clk_i) disable iff (!rst_ni) cmd_start_o == $past(
        cmd_start_i
    );
  endproperty
  assert property (p_start_follows);

  property p_cmd_stable;
    @(posedge clk_i) disable iff (!rst_ni) !cmd_start_o |-> $stable(
        cmd_o
    );
  endproperty
  assert property (p_cmd_stable);
`endif

endmodule
