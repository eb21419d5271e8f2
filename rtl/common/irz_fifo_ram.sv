module irz_fifo_ram #(
    parameter type T = logic,
    parameter int unsigned Depth = 64,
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

  localparam int unsigned Width = $bits(T);
  localparam int unsigned AddrW = $clog2(Depth);
  localparam logic [AddrW-1:0] LastAddr = AddrW'(Depth - 1);
  localparam logic [CountW-1:0] FullCount = CountW'(Depth);
  localparam int unsigned OutDepth = 2;
  localparam int unsigned OutCountW = $clog2(OutDepth + 1);

  if (Depth < 4) begin : gen_depth_check
    $error("irz_fifo_ram: Depth must be at least 4, use irz_fifo for shallower queues");
  end

  logic [    AddrW-1:0] write_addr_q;
  logic [    AddrW-1:0] read_addr_q;
  logic [   CountW-1:0] count_q;
  logic [   CountW-1:0] ram_count_q;
  logic                 read_pending_q;
  logic                 push;
  logic                 pop;
  logic                 ram_read;
  logic [    Width-1:0] ram_rdata;
  logic                 out_in_ready;
  logic [OutCountW-1:0] out_count;

  assign in_ready_o = (count_q != FullCount);
  assign count_o = count_q;
  assign push = in_valid_i && in_ready_o;
  assign pop = out_valid_o && out_ready_i;

  // read ahead while the output stage, counting the read in flight, has room after this cycle's
  // pop; the pop term keeps full rate with only two output entries
  assign ram_read = (ram_count_q != '0) &&
      (((CountW'(out_count) + CountW'(read_pending_q)) < CountW'(OutDepth)) || pop) && !flush_i;

  // pointers and counts
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      write_addr_q <= '0;
      read_addr_q <= '0;
      count_q <= '0;
      ram_count_q <= '0;
      read_pending_q <= 1'b0;
    end else if (flush_i) begin
      write_addr_q <= '0;
      read_addr_q <= '0;
      count_q <= '0;
      ram_count_q <= '0;
      read_pending_q <= 1'b0;
    end else begin
      if (push) begin
        write_addr_q <= (write_addr_q == LastAddr) ? '0 : write_addr_q + 1'b1;
      end
      if (ram_read) begin
        read_addr_q <= (read_addr_q == LastAddr) ? '0 : read_addr_q + 1'b1;
      end
      if (push && !pop) begin
        count_q <= count_q + 1'b1;
      end else if (pop && !push) begin
        count_q <= count_q - 1'b1;
      end
      if (push && !ram_read) begin
        ram_count_q <= ram_count_q + 1'b1;
      end else if (ram_read && !push) begin
        ram_count_q <= ram_count_q - 1'b1;
      end
      read_pending_q <= ram_read;
    end
  end

  irz_ram_1r1w #(
      .Width(Width),
      .Depth(Depth)
  ) u_ram (
      .clk_i  (clk_i),
      .we_i   (push && !flush_i),
      .waddr_i(write_addr_q),
      .wdata_i(in_data_i),
      .re_i   (ram_read),
      .raddr_i(read_addr_q),
      .rdata_o(ram_rdata)
  );

  irz_fifo #(
      .T    (T),
      .Depth(OutDepth)
  ) u_out (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (flush_i),
      .in_valid_i (read_pending_q),
      .in_ready_o (out_in_ready),
      .in_data_i  (T'(ram_rdata)),
      .out_valid_o(out_valid_o),
      .out_ready_i(out_ready_i),
      .out_data_o (out_data_o),
      .count_o    (out_count)
  );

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

  property p_count_split;
    @(posedge clk_i) disable iff (!rst_ni)
    count_q == ram_count_q + CountW'(read_pending_q) + CountW'(out_count);
  endproperty
  assert property (p_count_split);

  property p_read_lands;
    @(posedge clk_i) disable iff (!rst_ni) read_pending_q |-> out_in_ready;
  endproperty
  assert property (p_read_lands);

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
  int unsigned hidden_q;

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

  // cycles in which entries are held but none is shown
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      hidden_q <= 0;
    end else if (flush_i || out_valid_o || (count_q == '0)) begin
      hidden_q <= 0;
    end else begin
      hidden_q <= hidden_q + 1;
    end
  end

  property p_model_count;
    @(posedge clk_i) disable iff (!rst_ni) int'(count_q) == model_size_q;
  endproperty
  assert property (p_model_count);

  property p_model_order;
    @(posedge clk_i) disable iff (!rst_ni) out_valid_o |-> out_data_o == model_head_q;
  endproperty
  assert property (p_model_order);

  property p_head_shown;
    @(posedge clk_i) disable iff (!rst_ni) hidden_q <= 2;
  endproperty
  assert property (p_head_shown);
`endif

endmodule
