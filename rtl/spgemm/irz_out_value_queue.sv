module irz_out_value_queue #(
    parameter  int unsigned Depth  = 4,
    localparam int unsigned CountW = $clog2(Depth + 1)
) (
    input  logic                                        clk_i,
    input  logic                                        rst_ni,
    input  logic                                        flush_i,
    input  logic                                        in_valid_i,
    output logic                                        in_ready_o,
    input  irz_pkg::axi_addr_t                          in_addr_i,
    input  logic                                        in_wide_i,
    input  logic               [irz_pkg::AccBlockW-1:0] in_sum_i,
    output logic                                        out_valid_o,
    input  logic                                        out_ready_i,
    output irz_pkg::axi_addr_t                          out_addr_o,
    output logic                                        out_wide_o,
    output logic               [irz_pkg::AccBlockW-1:0] out_sum_o,
    output logic               [            CountW-1:0] count_o
);

  import irz_pkg::*;

  // a module of its own so that layout can take the queue as a block
  typedef struct packed {
    axi_addr_t            addr;
    logic                 wide;
    logic [AccBlockW-1:0] sum;
  } value_t;

  value_t in_entry;
  value_t out_entry;

  assign in_entry = '{addr: in_addr_i, wide: in_wide_i, sum: in_sum_i};

  irz_fifo #(
      .T    (value_t),
      .Depth(Depth)
  ) u_fifo (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (flush_i),
      .in_valid_i (in_valid_i),
      .in_ready_o (in_ready_o),
      .in_data_i  (in_entry),
      .out_valid_o(out_valid_o),
      .out_ready_i(out_ready_i),
      .out_data_o (out_entry),
      .count_o    (count_o)
  );

  assign out_addr_o = out_entry.addr;
  assign out_wide_o = out_entry.wide;
  assign out_sum_o  = out_entry.sum;

endmodule
