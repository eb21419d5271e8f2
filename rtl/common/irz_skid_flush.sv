module irz_skid_flush #(
    parameter type T = logic
) (
    input  logic clk_i,
    input  logic rst_ni,
    input  logic flush_i,
    input  logic in_valid_i,
    output logic in_ready_o,
    input  T     in_data_i,
    output logic out_valid_o,
    input  logic out_ready_i,
    output T     out_data_o
);

  logic main_valid_q;
  logic skid_valid_q;
  T     main_data_q;
  T     skid_data_q;
  logic main_free;
  logic push;

  // ready from a flop, so no combinational path crosses the stage
  assign in_ready_o = !skid_valid_q;
  assign out_valid_o = main_valid_q;
  assign out_data_o = main_data_q;

  assign main_free = !main_valid_q || out_ready_i;
  assign push = in_valid_i && in_ready_o;

  // a transfer in the flush cycle is taken and dropped
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      main_valid_q <= 1'b0;
      skid_valid_q <= 1'b0;
    end else if (flush_i) begin
      main_valid_q <= 1'b0;
      skid_valid_q <= 1'b0;
    end else if (main_free) begin
      main_valid_q <= skid_valid_q || in_valid_i;
      skid_valid_q <= 1'b0;
    end else if (push) begin
      skid_valid_q <= 1'b1;
    end
  end

  always_ff @(posedge clk_i) begin
    if (main_free) begin
      if (skid_valid_q) begin
        main_data_q <= skid_data_q;
      end else if (in_valid_i) begin
        main_data_q <= in_data_i;
      end
    end else if (push) begin
      skid_data_q <= in_data_i;
    end
  end

`ifndef SYNTHESIS
  property p_skid_only_when_main;
    @(posedge clk_i) disable iff (!rst_ni) skid_valid_q |-> main_valid_q;
  endproperty
  assert property (p_skid_only_when_main);

  property p_in_hold;
    @(posedge clk_i) disable iff (!rst_ni || flush_i)
    in_valid_i && !in_ready_o |=> in_valid_i && $stable(
        in_data_i
    );
  endproperty
  assert property (p_in_hold);

  property p_out_hold;
    @(posedge clk_i) disable iff (!rst_ni || flush_i)
    out_valid_o && !out_ready_i |=> out_valid_o && $stable(
        out_data_o
    );
  endproperty
  assert property (p_out_hold);

  property p_flush_empties;
    @(posedge clk_i) disable iff (!rst_ni) flush_i |=> !out_valid_o && in_ready_o;
  endproperty
  assert property (p_flush_empties);

  // reference queue, read through registers so the assertions sample it like design state
  T            model_q      [$];
  T            model_head_q;
  int unsigned model_size_q;

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      model_q.delete();
    end else if (flush_i) begin
      model_q.delete();
    end else begin
      if (out_valid_o && out_ready_i) begin
        void'(model_q.pop_front());
      end
      if (push) begin
        model_q.push_back(in_data_i);
      end
    end
    model_size_q <= model_q.size();
    model_head_q <= (model_q.size() != 0) ? model_q[0] : T'('0);
  end

  property p_model_count;
    @(posedge clk_i) disable iff (!rst_ni) model_size_q == int'(main_valid_q) + int'(skid_valid_q);
  endproperty
  assert property (p_model_count);

  property p_model_order;
    @(posedge clk_i) disable iff (!rst_ni) out_valid_o |-> out_data_o == model_head_q;
  endproperty
  assert property (p_model_order);
`endif

endmodule
