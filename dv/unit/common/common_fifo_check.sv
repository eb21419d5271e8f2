// kind 0 is irz_fifo, 1 is irz_fifo_ram, 2 is irz_skid
module common_fifo_check #(
    parameter int unsigned Kind  = 0,
    parameter int unsigned Depth = 4
) (
    input  logic clk_i,
    input  logic rst_ni,
    input  int   in_rate_i,
    input  int   out_rate_i,
    input  int   flush_rate_i,
    input  logic active_i,
    input  logic full_rate_i,
    output int   errors_o,
    output int   pops_o
);

  typedef struct packed {
    logic [7:0]  tag;
    logic [23:0] payload;
  } item_t;

  localparam int unsigned CountW = $clog2(Depth + 1);

  logic                     flush;
  logic                     in_valid;
  logic                     in_ready;
  item_t                    in_data;
  logic                     out_valid;
  logic                     out_ready;
  item_t                    out_data;
  logic        [CountW-1:0] count;
  item_t                    model        [$];
  int unsigned              next_tag;
  int                       order_errors;
  int                       count_errors;

  assign errors_o = order_errors + count_errors;

  if (Kind == 0) begin : gen_fifo
    irz_fifo #(
        .T    (item_t),
        .Depth(Depth)
    ) u_dut (
        .clk_i      (clk_i),
        .rst_ni     (rst_ni),
        .flush_i    (flush),
        .in_valid_i (in_valid),
        .in_ready_o (in_ready),
        .in_data_i  (in_data),
        .out_valid_o(out_valid),
        .out_ready_i(out_ready),
        .out_data_o (out_data),
        .count_o    (count)
    );
  end else if (Kind == 1) begin : gen_fifo_ram
    irz_fifo_ram #(
        .T    (item_t),
        .Depth(Depth)
    ) u_dut (
        .clk_i      (clk_i),
        .rst_ni     (rst_ni),
        .flush_i    (flush),
        .in_valid_i (in_valid),
        .in_ready_o (in_ready),
        .in_data_i  (in_data),
        .out_valid_o(out_valid),
        .out_ready_i(out_ready),
        .out_data_o (out_data),
        .count_o    (count)
    );
  end else begin : gen_skid
    irz_skid #(
        .T(item_t)
    ) u_dut (
        .clk_i      (clk_i),
        .rst_ni     (rst_ni),
        .in_valid_i (in_valid),
        .in_ready_o (in_ready),
        .in_data_i  (in_data),
        .out_valid_o(out_valid),
        .out_ready_i(out_ready),
        .out_data_o (out_data)
    );
    assign count = '0;
  end

  initial begin
    order_errors = 0;
    count_errors = 0;
    pops_o = 0;
    next_tag = 0;
  end

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      model.delete();
      flush <= 1'b0;
      in_valid <= 1'b0;
      out_ready <= 1'b0;
    end else begin
      // occupancy before this edge
      if (Kind != 2 && int'(count) != model.size()) begin
        count_errors <= count_errors + 1;
        $display("%m: count %0d, model holds %0d", count, model.size());
      end

      // output side first, so a pop in a flush cycle still counts
      if (out_valid && out_ready) begin
        pops_o <= pops_o + 1;
        if (model.size() == 0) begin
          order_errors <= order_errors + 1;
          $display("%m: pop %h from an empty queue", out_data);
        end else begin
          if (out_data !== model[0]) begin
            order_errors <= order_errors + 1;
            $display("%m: popped %h, expected %h", out_data, model[0]);
          end
          void'(model.pop_front());
        end
      end
      if (flush) begin
        model.delete();
      end else if (in_valid && in_ready) begin
        model.push_back(in_data);
      end

      // capacity
      if (Kind != 2 && int'(count) > int'(Depth)) begin
        order_errors <= order_errors + 1;
        $display("%m: count %0d above depth", count);
      end

      // next stimulus; valid and data hold until accepted
      flush <= active_i && !full_rate_i && ($urandom_range(999) < flush_rate_i) && Kind != 2;
      if (!in_valid || in_ready || flush) begin
        in_valid <= active_i && (full_rate_i || ($urandom_range(99) < in_rate_i));
        in_data.tag <= 8'(next_tag);
        in_data.payload <= 24'($urandom);
        next_tag <= next_tag + 1;
      end
      out_ready <= full_rate_i || ($urandom_range(99) < out_rate_i);
    end
  end

endmodule
