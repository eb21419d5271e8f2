module irz_lzc #(
    parameter  int unsigned Width  = 64,
    localparam int unsigned CountW = $clog2(Width + 1)
) (
    input  logic [ Width-1:0] data_i,
    output logic [CountW-1:0] count_o
);

  // a one below the lsb bounds the count at Width for an all-zero input
  localparam int unsigned Levels = $clog2(Width + 1);
  localparam int unsigned Leaves = 2 ** Levels;

  logic [Leaves-1:0] padded;

  assign padded = Leaves'({data_i, 1'b1}) << (Leaves - Width - 1);

  // pairwise tree, node n of a level is more significant than node n+1
  always_comb begin
    logic [Leaves-1:0] node_valid;
    logic [Leaves-1:0][CountW-1:0] node_count;
    for (int unsigned n = 0; n < Leaves; n++) begin
      node_valid[n] = padded[Leaves-1-n];
      node_count[n] = '0;
    end
    for (int unsigned l = 1; l <= Levels; l++) begin
      for (int unsigned n = 0; n < (Leaves >> l); n++) begin
        node_count[n] = node_valid[2*n] ? node_count[2*n] :
            (node_count[2*n+1] | CountW'(2 ** (l - 1)));
        node_valid[n] = node_valid[2*n] | node_valid[2*n+1];
      end
    end
    count_o = node_count[0];
  end

endmodule
