module irz_vec_dot (
    input  logic                                    clk_i,
    input  logic                                    rst_ni,
    input  logic                                    clear_i,
    input  logic                                    load_i,
    input  irz_pkg::irz_dtype_e                     dtype_i,
    input  logic                [irz_pkg::DimW-1:0] count_i,
    // x and y beats from the read engine
    input  logic                                    beat_valid_i,
    output logic                                    beat_ready_o,
    input  irz_pkg::axi_data_t                      x_i,
    input  irz_pkg::axi_data_t                      y_i,
    // fp steps to lane 0
    output logic                                    step_valid_o,
    output logic                [             63:0] step_a_o,
    output logic                [             63:0] step_b_o,
    output logic                [             31:0] int_sum_o,
    output logic                                    issued_o,
    output logic                                    busy_o
);

  import irz_pkg::*;

  localparam int unsigned PosW = $clog2(BeatBytes);
  localparam int unsigned GapW = 2;

  logic                 fp64;
  logic                 int8;
  logic                 bf16;
  logic      [PosW-1:0] last_pos;
  logic      [GapW-1:0] period;

  logic                 have_q;
  logic      [DimW-1:0] left_q;
  logic      [PosW-1:0] pos_q;
  logic      [GapW-1:0] gap_q;
  axi_data_t            x_q;
  axi_data_t            y_q;

  logic                 issue;
  logic                 beat_done;
  logic                 take;

  assign fp64 = (dtype_i == TypeFp64);
  assign int8 = (dtype_i == TypeInt8);
  assign bf16 = (dtype_i == TypeBf16);

  // elements per beat and issue spacing follow the type
  always_comb begin
    case (dtype_i)
      TypeFp64: begin
        last_pos = PosW'(BeatBytes / 8 - 1);
        period   = GapW'(Fp64AddStages - 1);
      end
      TypeFp32: begin
        last_pos = PosW'(BeatBytes / 4 - 1);
        period   = GapW'(Fp32AddStages - 1);
      end
      TypeBf16: begin
        last_pos = PosW'(BeatBytes / 2 - 1);
        period   = GapW'(Fp32AddStages - 1);
      end
      default: begin
        last_pos = PosW'(BeatBytes - 1);
        period   = '0;
      end
    endcase
  end

  assign issue = !clear_i && have_q && (gap_q == '0) && (left_q != '0);
  assign beat_done = issue && ((pos_q == last_pos) || (left_q == DimW'(1)));
  assign take = !clear_i && beat_valid_i &&
      ((!have_q && (left_q != '0)) || (beat_done && (left_q != DimW'(1))));
  assign beat_ready_o = take;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      have_q <= 1'b0;
      left_q <= '0;
      pos_q  <= '0;
      gap_q  <= '0;
    end else if (clear_i) begin
      have_q <= 1'b0;
      left_q <= '0;
      pos_q  <= '0;
      gap_q  <= '0;
    end else if (load_i) begin
      have_q <= 1'b0;
      left_q <= count_i;
      pos_q  <= '0;
      gap_q  <= '0;
    end else begin
      if (take) begin
        have_q <= 1'b1;
      end else if (beat_done) begin
        have_q <= 1'b0;
      end
      if (issue) begin
        left_q <= left_q - 1'b1;
        pos_q  <= beat_done ? '0 : pos_q + 1'b1;
        gap_q  <= period;
      end else if (gap_q != '0) begin
        gap_q <= gap_q - 1'b1;
      end
    end
  end

  // the current element always sits in the low bits
  always_ff @(posedge clk_i) begin
    if (take) begin
      x_q <= x_i;
      y_q <= y_i;
    end else if (issue) begin
      case (dtype_i)
        TypeFp64: begin
          x_q <= x_q >> 64;
          y_q <= y_q >> 64;
        end
        TypeFp32: begin
          x_q <= x_q >> 32;
          y_q <= y_q >> 32;
        end
        TypeBf16: begin
          x_q <= x_q >> 16;
          y_q <= y_q >> 16;
        end
        default: begin
          x_q <= x_q >> 8;
          y_q <= y_q >> 8;
        end
      endcase
    end
  end

  assign step_valid_o = issue && !int8;

  always_comb begin
    if (fp64) begin
      step_a_o = x_q[63:0];
      step_b_o = y_q[63:0];
    end else if (bf16) begin
      step_a_o = {32'd0, x_q[15:0], 16'd0};
      step_b_o = {32'd0, y_q[15:0], 16'd0};
    end else begin
      step_a_o = {32'd0, x_q[31:0]};
      step_b_o = {32'd0, y_q[31:0]};
    end
  end

  // int8 chain, one element per cycle
  logic        prod_valid_q;
  logic [15:0] prod_q;
  logic [31:0] int_sum_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      prod_valid_q <= 1'b0;
      int_sum_q <= '0;
    end else if (load_i) begin
      prod_valid_q <= 1'b0;
      int_sum_q <= '0;
    end else begin
      prod_valid_q <= issue && int8;
      if (prod_valid_q) begin
        int_sum_q <= int_sum_q + 32'($signed(prod_q));
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (issue) begin
      prod_q <= 16'($signed(x_q[7:0]) * $signed(y_q[7:0]));
    end
  end

  assign int_sum_o = int_sum_q;
  assign issued_o  = (left_q == '0);
  assign busy_o    = have_q || prod_valid_q;

`ifndef SYNTHESIS
  property p_take_needs_room;
    @(posedge clk_i) disable iff (!rst_ni) take |-> !have_q || beat_done;
  endproperty
  assert property (p_take_needs_room);

  property p_issue_has_data;
    @(posedge clk_i) disable iff (!rst_ni) issue |-> have_q;
  endproperty
  assert property (p_issue_has_data);

  property p_empty_when_issued;
    @(posedge clk_i) disable iff (!rst_ni || clear_i) left_q == '0 |-> !have_q;
  endproperty
  assert property (p_empty_when_issued);
`endif

endmodule
