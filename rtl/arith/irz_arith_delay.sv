module irz_arith_delay #(
    parameter type T = logic,
    parameter int unsigned Depth = 1
) (
    input  logic clk_i,
    input  logic rst_ni,
    input  logic valid_i,
    input  T     data_i,
    output logic valid_o,
    output T     data_o
);

  if (Depth == 0) begin : g_wire
    logic unused_clock;

    assign unused_clock = clk_i ^ rst_ni;
    assign valid_o = valid_i;
    assign data_o = data_i;
  end else begin : g_regs
    logic [Depth-1:0] valid_q;
    T [Depth-1:0] data_q;

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        valid_q <= '0;
      end else begin
        valid_q[0] <= valid_i;
        for (int unsigned i = 1; i < Depth; i++) begin
          valid_q[i] <= valid_q[i-1];
        end
      end
    end

    // data flops load only behind a valid stage
    always_ff @(posedge clk_i) begin
      if (valid_i) begin
        data_q[0] <= data_i;
      end
      for (int unsigned i = 1; i < Depth; i++) begin
        if (valid_q[i-1]) begin
          data_q[i] <= data_q[i-1];
        end
      end
    end

    assign valid_o = valid_q[Depth-1];
    assign data_o  = data_q[Depth-1];
  end

endmodule
