module irz_skid_formal (
    input logic clk_i,
    input logic rst_ni,
    input logic in_valid_i,
    input logic out_ready_i
);

  typedef logic [2:0] seq_t;

  logic in_ready;
  logic out_valid;
  seq_t out_data;
  logic push;
  logic pop;
  seq_t push_seq_q;
  seq_t pop_seq_q;
  seq_t held;
  logic stall_q;
  seq_t stall_data_q;

  irz_skid #(
      .T(seq_t)
  ) u_dut (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (in_valid_i),
      .in_ready_o (in_ready),
      .in_data_i  (push_seq_q),
      .out_valid_o(out_valid),
      .out_ready_i(out_ready_i),
      .out_data_o (out_data)
  );

  assign push = in_valid_i && in_ready;
  assign pop  = out_valid && out_ready_i;
  assign held = push_seq_q - pop_seq_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      push_seq_q <= '0;
      pop_seq_q <= '0;
      stall_q <= 1'b0;
      stall_data_q <= '0;
    end else begin
      push_seq_q <= push_seq_q + seq_t'(push);
      pop_seq_q <= pop_seq_q + seq_t'(pop);
      stall_q <= out_valid && !out_ready_i;
      stall_data_q <= out_data;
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

  always_comb begin
    if (rst_ni) begin
      assert (held <= 3'd2);
      assert (out_valid == (held != '0));
      assert (in_ready == (held != 3'd2));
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
