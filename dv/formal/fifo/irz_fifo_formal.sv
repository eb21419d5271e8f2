module irz_fifo_formal #(
    parameter int unsigned Depth = 3,
    parameter bit Ram = 1'b0
) (
    input logic clk_i,
    input logic rst_ni,
    input logic flush_i,
    input logic in_valid_i,
    input logic out_ready_i
);

  localparam int unsigned CountW = $clog2(Depth + 1);
  localparam int unsigned SeqW = CountW + 1;

  typedef logic [SeqW-1:0] seq_t;

  logic              in_ready;
  seq_t              in_data;
  logic              out_valid;
  seq_t              out_data;
  logic [CountW-1:0] count;
  logic              push;
  logic              pop;
  seq_t              push_seq_q;
  seq_t              pop_seq_q;
  logic              stall_q;
  seq_t              stall_data_q;
  logic [       1:0] wait_q;

  // every entry carries its push number, so a lost, repeated or reordered entry shows at the output
  assign in_data = push_seq_q;

  if (Ram) begin : gen_ram
    irz_fifo_ram #(
        .T    (seq_t),
        .Depth(Depth)
    ) u_dut (
        .clk_i      (clk_i),
        .rst_ni     (rst_ni),
        .flush_i    (flush_i),
        .in_valid_i (in_valid_i),
        .in_ready_o (in_ready),
        .in_data_i  (in_data),
        .out_valid_o(out_valid),
        .out_ready_i(out_ready_i),
        .out_data_o (out_data),
        .count_o    (count)
    );
  end else begin : gen_flops
    irz_fifo #(
        .T    (seq_t),
        .Depth(Depth)
    ) u_dut (
        .clk_i      (clk_i),
        .rst_ni     (rst_ni),
        .flush_i    (flush_i),
        .in_valid_i (in_valid_i),
        .in_ready_o (in_ready),
        .in_data_i  (in_data),
        .out_valid_o(out_valid),
        .out_ready_i(out_ready_i),
        .out_data_o (out_data),
        .count_o    (count)
    );
  end

  assign push = in_valid_i && in_ready && !flush_i;
  assign pop  = out_valid && out_ready_i && !flush_i;

  // push and pop numbers
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      push_seq_q <= '0;
      pop_seq_q <= '0;
      stall_q <= 1'b0;
      stall_data_q <= '0;
      wait_q <= '0;
    end else if (flush_i) begin
      push_seq_q <= '0;
      pop_seq_q <= '0;
      stall_q <= 1'b0;
      wait_q <= '0;
    end else begin
      push_seq_q <= push_seq_q + seq_t'(push);
      pop_seq_q <= pop_seq_q + seq_t'(pop);
      stall_q <= out_valid && !out_ready_i;
      stall_data_q <= out_data;
      wait_q <= (count != '0 && !out_valid) ? wait_q + 1'b1 : '0;
    end
  end

`ifdef FORMAL
  logic first_q = 1'b1;

  always_ff @(posedge clk_i) begin
    first_q <= 1'b0;
  end

  always_comb begin
    if (first_q) begin
      assume (!rst_ni);
    end
  end

  // a ram queue shows its head two cycles after the push, a flop queue at once
  always_comb begin
    if (rst_ni) begin
      assert (wait_q <= (Ram ? 2'd2 : 2'd0));
      assert (count <= CountW'(Depth));
      assert (in_ready == (count != CountW'(Depth)));
      assert ({1'b0, count} == seq_t'(push_seq_q - pop_seq_q));
      if (out_valid) begin
        assert (out_data == pop_seq_q);
      end
      if (stall_q) begin
        assert (out_valid && (out_data == stall_data_q));
      end
    end
  end
`endif

endmodule
