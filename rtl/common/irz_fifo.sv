module irz_fifo #(
    parameter type T = logic,
    parameter int unsigned Depth = 2,
    localparam int unsigned CountW = $clog2(Depth + 1)
) (
    input  logic              clk_i,
    input  logic              rst_ni,
    input  logic              flush_i,
    input  logic              in_valid_i,
    output logic              in_ready_o,
    input  T                  in_data_i,
    output logic              out_valid_o,
    input  logic              out_ready_i,
    output T                  out_data_o,
    output logic [CountW-1:0] count_o
);

  localparam int unsigned PtrW = (Depth > 1) ? $clog2(Depth) : 1;
  localparam logic [PtrW-1:0] LastPtr = PtrW'(Depth - 1);
  localparam logic [CountW-1:0] FullCount = CountW'(Depth);

  if (Depth < 1) begin : gen_depth_check
    $error("irz_fifo: Depth must be at least 1");
  end

  T                  storage_q   [Depth];
  logic [  PtrW-1:0] write_ptr_q;
  logic [  PtrW-1:0] read_ptr_q;
  logic [CountW-1:0] count_q;
  logic              push;
  logic              pop;

  assign in_ready_o = (count_q != FullCount);
  assign out_valid_o = (count_q != '0);
  assign out_data_o = storage_q[read_ptr_q];
  assign count_o = count_q;

  assign push = in_valid_i && in_ready_o;
  assign pop = out_valid_o && out_ready_i;

  // pointers and count
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      write_ptr_q <= '0;
      read_ptr_q <= '0;
      count_q <= '0;
    end else if (flush_i) begin
      write_ptr_q <= '0;
      read_ptr_q <= '0;
      count_q <= '0;
    end else begin
      if (push) begin
        write_ptr_q <= (write_ptr_q == LastPtr) ? '0 : write_ptr_q + 1'b1;
      end
      if (pop) begin
        read_ptr_q <= (read_ptr_q == LastPtr) ? '0 : read_ptr_q + 1'b1;
      end
      if (push && !pop) begin
        count_q <= count_q + 1'b1;
      end else if (pop && !push) begin
        count_q <= count_q - 1'b1;
      end
    end
  end

  // storage
  always_ff @(posedge clk_i) begin
    if (push && !flush_i) begin
      storage_q[write_ptr_q] <= in_data_i;
    end
  end

`ifndef SYNTHESIS
  property p_no_push_when_full;
    @(posedge clk_i) disable iff (!rst_ni) (count_q == FullCount) |-> !in_ready_o;
  endproperty
  assert property (p_no_push_when_full);

  property p_no_pop_when_empty;
    @(posedge clk_i) disable iff (!rst_ni) (count_q == '0) |-> !out_valid_o;
  endproperty
  assert property (p_no_pop_when_empty);

  if (2 ** CountW - 1 != Depth) begin : gen_count_bound
    property p_count_bound;
      @(posedge clk_i) disable iff (!rst_ni) count_q <= FullCount;
    endproperty
    assert property (p_count_bound);
  end

  property p_count_step;
    @(posedge clk_i) disable iff (!rst_ni) !flush_i |=> count_q == $past(
        count_q
    ) + $past(
        CountW'(push)
    ) - $past(
        CountW'(pop)
    );
  endproperty
  assert property (p_count_step);

  property p_out_hold;
    @(posedge clk_i) disable iff (!rst_ni)
    out_valid_o && !out_ready_i && !flush_i |=> out_valid_o && $stable(
        out_data_o
    );
  endproperty
  assert property (p_out_hold);

  // reference queue, read through registers so the assertions sample it like design state
  T            model_q      [$];
  T            model_head_q;
  int unsigned model_size_q;

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni || flush_i) begin
      model_q.delete();
    end else begin
      if (pop) begin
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
    @(posedge clk_i) disable iff (!rst_ni) int'(count_q) == model_size_q;
  endproperty
  assert property (p_model_count);

  property p_model_order;
    @(posedge clk_i) disable iff (!rst_ni) out_valid_o |-> out_data_o == model_head_q;
  endproperty
  assert property (p_model_order);
`endif

endmodule
