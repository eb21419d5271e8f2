module irz_fifo_formal_top #(
    parameter bit Ram = 1'b0,
    parameter int unsigned MinDepth = 1,
    parameter int unsigned MaxDepth = 4
) (
    input logic                     clk_i,
    input logic                     rst_ni,
    input logic [MaxDepth:MinDepth] flush_i,
    input logic [MaxDepth:MinDepth] in_valid_i,
    input logic [MaxDepth:MinDepth] out_ready_i
);

  for (genvar d = MinDepth; d <= MaxDepth; d++) begin : gen_depth
    irz_fifo_formal #(
        .Depth(d),
        .Ram  (Ram)
    ) u_fifo (
        .clk_i      (clk_i),
        .rst_ni     (rst_ni),
        .flush_i    (flush_i[d]),
        .in_valid_i (in_valid_i[d]),
        .out_ready_i(out_ready_i[d])
    );
  end

endmodule
