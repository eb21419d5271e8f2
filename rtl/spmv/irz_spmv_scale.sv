module irz_spmv_scale (
    input  logic                      clk_i,
    input  logic                      rst_ni,
    input  logic                      start_i,
    input  logic                      kill_i,
    /* verilator lint_off UNUSEDSIGNAL */
    input  irz_pkg::irz_cmd_t         cmd_i,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic                      busy_o,
    output logic                      flag_invalid_o,
    output logic                      flag_overflow_o,
    input  logic                      in_valid_i,
    output logic                      in_ready_o,
    input  irz_pkg::irz_spmv_rowvec_t in_i,
    // RdYOld
    output logic                      rd_req_valid_o,
    input  logic                      rd_req_ready_i,
    output irz_pkg::irz_rd_req_t      rd_req_o,
    input  logic                      rd_rsp_valid_i,
    output logic                      rd_rsp_ready_o,
    /* verilator lint_off UNUSEDSIGNAL */
    input  irz_pkg::irz_rd_rsp_t      rd_rsp_i,
    /* verilator lint_on UNUSEDSIGNAL */
    // scaled block rows
    output logic                      out_valid_o,
    input  logic                      out_ready_i,
    output irz_pkg::irz_spmv_rowvec_t out_o
);

  import irz_pkg::*;

  localparam int unsigned OutDepth = 16;
  localparam int unsigned PendDepth = 16;
  localparam int unsigned OccW = $clog2(OutDepth + 1);
  localparam int unsigned Lat32 = Fp32AddStages + Fp32MulStages + Fp32AddStages;
  localparam int unsigned Lat64 = Fp64AddStages + Fp64MulStages + Fp64AddStages;
  localparam int unsigned Lanes = 4;

  typedef struct packed {
    logic [BlkDimW-1:0] row;
    logic [Lanes-1:0]   in_range;
  } meta_t;

  logic                                       clear;
  irz_dtype_e                                 dtype;
  logic                                       fp64;
  logic                                       int8;
  logic                                       beta_zero;
  logic             [                   63:0] alpha;
  logic             [                   63:0] beta;

  logic                                       pend_in_ready;
  logic                                       pend_valid;
  irz_spmv_rowvec_t                           pend_head;
  /* verilator lint_off UNUSEDSIGNAL */
  logic             [$clog2(PendDepth+1)-1:0] pend_count;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                                       req_valid_q;
  irz_rd_req_t                                req_q;
  logic             [               OccW-1:0] occupancy_q;
  logic                                       credit;
  logic                                       pipe_valid;
  irz_spmv_rowvec_t                           pipe_row;
  axi_data_t                                  pipe_old_beat;
  logic             [            RawVecW-1:0] pipe_old;
  meta_t                                      pipe_meta;

  logic                                       out_push;
  logic             [            RawVecW-1:0] out_vec;
  meta_t                                      out_meta;
  logic                                       out_in_ready;
  /* verilator lint_off UNUSEDSIGNAL */
  logic             [               OccW-1:0] out_count;
  /* verilator lint_on UNUSEDSIGNAL */

  assign clear = start_i || kill_i;
  assign dtype = irz_dtype_e'(cmd_i.desc.dtype);
  assign fp64  = (dtype == TypeFp64);
  assign int8  = (dtype == TypeInt8);
  assign alpha = desc_alpha(cmd_i.desc);
  assign beta  = desc_beta(cmd_i.desc);

  always_comb begin
    case (dtype)
      TypeFp64: beta_zero = (beta[62:0] == '0);
      TypeInt8: beta_zero = (beta[31:0] == '0);
      default:  beta_zero = (beta[30:0] == '0);
    endcase
  end

  // old y reads, one beat per block row, in row order of arrival
  assign credit = (occupancy_q < OccW'(OutDepth));
  assign in_ready_o = !clear && (beta_zero ? credit : (pend_in_ready && (!req_valid_q || rd_req_ready_i)));

  irz_fifo_ram #(
      .T    (irz_spmv_rowvec_t),
      .Depth(PendDepth)
  ) u_pending (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (clear),
      .in_valid_i (in_valid_i && in_ready_o && !beta_zero),
      .in_ready_o (pend_in_ready),
      .in_data_i  (in_i),
      .out_valid_o(pend_valid),
      .out_ready_i(pipe_valid && !beta_zero),
      .out_data_o (pend_head),
      .count_o    (pend_count)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      req_valid_q <= 1'b0;
      req_q <= '0;
    end else if (clear) begin
      req_valid_q <= 1'b0;
    end else if (in_valid_i && in_ready_o && !beta_zero) begin
      /* verilator lint_off UNUSEDSIGNAL */
      axi_addr_t y_addr;
      /* verilator lint_on UNUSEDSIGNAL */
      y_addr = desc_out(cmd_i.desc) + (AxiAddrW'(in_i.row) << (3'd4 + 3'(fp64)));
      req_valid_q <= 1'b1;
      req_q <= '{addr: {y_addr[AxiAddrW-1:6], 6'd0}, len: 2'd0};
    end else if (rd_req_ready_i) begin
      req_valid_q <= 1'b0;
    end
  end

  assign rd_req_valid_o = req_valid_q;
  assign rd_req_o = req_q;
  assign rd_rsp_ready_o = clear || (pend_valid && credit);

  // pipeline entry
  assign pipe_valid = !clear && credit && (beta_zero ? in_valid_i : (pend_valid && rd_rsp_valid_i));
  assign pipe_row = beta_zero ? in_i : pend_head;
  assign pipe_old_beat = rd_rsp_i.data;

  always_comb begin
    logic [5:0] offset;
    offset = 6'(pipe_row.row << (3'd4 + 3'(fp64)));
    pipe_old = RawVecW'(pipe_old_beat >> {offset, 3'd0});
    pipe_meta.row = pipe_row.row;
    for (int i = 0; i < Lanes; i++) begin
      pipe_meta.in_range[i] = ({pipe_row.row, 2'(i)} < (BlkDimW + 2)'(cmd_i.desc.m));
    end
  end

  // fp32 lanes: beta y_old first, then alpha s with that addend
  /* verilator lint_off UNUSEDSIGNAL */
  logic [  Lanes-1:0] p1_valid32;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [       31:0] p1_result32   [        Lanes];
  logic [  Lanes-1:0] p1_invalid32;
  logic [  Lanes-1:0] p1_overflow32;
  logic [  Lanes-1:0] p2_valid32;
  logic [       31:0] p2_result32   [        Lanes];
  logic [  Lanes-1:0] p2_invalid32;
  logic [  Lanes-1:0] p2_overflow32;
  /* verilator lint_off UNUSEDSIGNAL */
  logic [  Lanes-1:0] p1_valid64;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [       63:0] p1_result64   [        Lanes];
  logic [  Lanes-1:0] p1_invalid64;
  logic [  Lanes-1:0] p1_overflow64;
  /* verilator lint_off UNUSEDSIGNAL */
  logic [  Lanes-1:0] p2_valid64;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [       63:0] p2_result64   [        Lanes];
  logic [  Lanes-1:0] p2_invalid64;
  logic [  Lanes-1:0] p2_overflow64;

  // sums and masks wait for the first pass
  logic [RawVecW-1:0] s_delay_q     [Fp64AddStages];
  logic [  Lanes-1:0] go_delay_q    [Fp64AddStages];
  /* verilator lint_off UNUSEDSIGNAL */
  logic [RawVecW-1:0] s32;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [RawVecW-1:0] s64;
  logic [  Lanes-1:0] go32;
  logic [  Lanes-1:0] go64;
  logic [  Lanes-1:0] pipe_go;

  assign pipe_go = pipe_valid ? pipe_meta.in_range : '0;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int s = 0; s < Fp64AddStages; s++) begin
        go_delay_q[s] <= '0;
      end
    end else if (clear) begin
      for (int s = 0; s < Fp64AddStages; s++) begin
        go_delay_q[s] <= '0;
      end
    end else begin
      go_delay_q[0] <= pipe_go;
      for (int s = 1; s < Fp64AddStages; s++) begin
        go_delay_q[s] <= go_delay_q[s-1];
      end
    end
  end

  always_ff @(posedge clk_i) begin
    s_delay_q[0] <= pipe_row.vec;
    for (int s = 1; s < Fp64AddStages; s++) begin
      s_delay_q[s] <= s_delay_q[s-1];
    end
  end

  assign s32  = s_delay_q[Fp32AddStages-1];
  assign s64  = s_delay_q[Fp64AddStages-1];
  assign go32 = go_delay_q[Fp32AddStages-1];
  assign go64 = go_delay_q[Fp64AddStages-1];

  for (genvar i = 0; i < Lanes; i++) begin : gen_lane
    irz_fma_fp32 u_beta32 (
        .clk_i      (clk_i),
        .rst_ni     (rst_ni),
        .in_valid_i (pipe_go[i] && !beta_zero && !fp64 && !int8),
        .skip_i     (1'b0),
        .a_i        (beta[31:0]),
        .b_i        (pipe_old[32*i+:32]),
        .c_i        (32'h8000_0000),
        .out_valid_o(p1_valid32[i]),
        .result_o   (p1_result32[i]),
        .invalid_o  (p1_invalid32[i]),
        .overflow_o (p1_overflow32[i])
    );

    irz_fma_fp32 u_alpha32 (
        .clk_i      (clk_i),
        .rst_ni     (rst_ni),
        .in_valid_i (go32[i] && !fp64 && !int8),
        .skip_i     (1'b0),
        .a_i        (alpha[31:0]),
        .b_i        (s32[32*i+:32]),
        .c_i        (beta_zero ? 32'h8000_0000 : p1_result32[i]),
        .out_valid_o(p2_valid32[i]),
        .result_o   (p2_result32[i]),
        .invalid_o  (p2_invalid32[i]),
        .overflow_o (p2_overflow32[i])
    );

    irz_fma_fp64 u_beta64 (
        .clk_i      (clk_i),
        .rst_ni     (rst_ni),
        .in_valid_i (pipe_go[i] && !beta_zero && fp64),
        .skip_i     (1'b0),
        .a_i        (beta),
        .b_i        (pipe_old[64*i+:64]),
        .c_i        (64'h8000_0000_0000_0000),
        .out_valid_o(p1_valid64[i]),
        .result_o   (p1_result64[i]),
        .invalid_o  (p1_invalid64[i]),
        .overflow_o (p1_overflow64[i])
    );

    irz_fma_fp64 u_alpha64 (
        .clk_i      (clk_i),
        .rst_ni     (rst_ni),
        .in_valid_i (go64[i] && fp64),
        .skip_i     (1'b0),
        .a_i        (alpha),
        .b_i        (s64[64*i+:64]),
        .c_i        (beta_zero ? 64'h8000_0000_0000_0000 : p1_result64[i]),
        .out_valid_o(p2_valid64[i]),
        .result_o   (p2_result64[i]),
        .invalid_o  (p2_invalid64[i]),
        .overflow_o (p2_overflow64[i])
    );
  end

  // int8 outputs: alpha s + beta y_old with 32-bit wrap, 16-bit partial products
  logic [Lanes-1:0] int_go_q  [Lat32];
  logic [     31:0] int_y_q   [Lat32] [Lanes];
  logic [     31:0] int_part_q[Lanes] [    6];

  always_ff @(posedge clk_i) begin
    for (int i = 0; i < Lanes; i++) begin
      logic [31:0] s;
      logic [31:0] old;
      s   = pipe_row.vec[32*i+:32];
      old = beta_zero ? 32'd0 : pipe_old[32*i+:32];
      int_part_q[i][0] <= alpha[15:0] * s[15:0];
      int_part_q[i][1] <= {16'(alpha[15:0] * s[31:16]), 16'd0};
      int_part_q[i][2] <= {16'(alpha[31:16] * s[15:0]), 16'd0};
      int_part_q[i][3] <= beta[15:0] * old[15:0];
      int_part_q[i][4] <= {16'(beta[15:0] * old[31:16]), 16'd0};
      int_part_q[i][5] <= {16'(beta[31:16] * old[15:0]), 16'd0};
      int_y_q[1][i] <= int_part_q[i][0] + int_part_q[i][1] + int_part_q[i][2] +
          int_part_q[i][3] + int_part_q[i][4] + int_part_q[i][5];
      for (int s2 = 2; s2 < Lat32; s2++) begin
        int_y_q[s2][i] <= int_y_q[s2-1][i];
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int s = 0; s < Lat32; s++) begin
        int_go_q[s] <= '0;
      end
    end else if (clear) begin
      for (int s = 0; s < Lat32; s++) begin
        int_go_q[s] <= '0;
      end
    end else begin
      int_go_q[0] <= int8 ? pipe_go : '0;
      for (int s = 1; s < Lat32; s++) begin
        int_go_q[s] <= int_go_q[s-1];
      end
    end
  end

  // row metadata follows the lanes
  logic  [Lat64-1:0] meta_valid_q;
  meta_t             meta_q       [Lat64];
  logic              out_valid32;
  logic              out_valid64;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      meta_valid_q <= '0;
    end else if (clear) begin
      meta_valid_q <= '0;
    end else begin
      meta_valid_q <= {meta_valid_q[Lat64-2:0], pipe_valid};
    end
  end

  always_ff @(posedge clk_i) begin
    meta_q[0] <= pipe_meta;
    for (int s = 1; s < Lat64; s++) begin
      meta_q[s] <= meta_q[s-1];
    end
  end

  assign out_valid32 = meta_valid_q[Lat32-1] && !fp64;
  assign out_valid64 = meta_valid_q[Lat64-1] && fp64;
  assign out_push = out_valid32 || out_valid64;
  assign out_meta = fp64 ? meta_q[Lat64-1] : meta_q[Lat32-1];

  always_comb begin
    out_vec = '0;
    for (int i = 0; i < Lanes; i++) begin
      if (fp64) begin
        out_vec[64*i+:64] = p2_result64[i];
      end else if (int8) begin
        out_vec[32*i+:32] = int_y_q[Lat32-1][i];
      end else begin
        out_vec[32*i+:32] = p2_result32[i];
      end
    end
  end

  irz_fifo_ram #(
      .T    (irz_spmv_rowvec_t),
      .Depth(OutDepth)
  ) u_out (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (clear),
      .in_valid_i (out_push),
      .in_ready_o (out_in_ready),
      .in_data_i  ('{row: out_meta.row, vec: out_vec}),
      .out_valid_o(out_valid_o),
      .out_ready_i(out_ready_i),
      .out_data_o (out_o),
      .count_o    (out_count)
  );

  // rows in the lanes or the output queue
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      occupancy_q <= '0;
    end else if (clear) begin
      occupancy_q <= '0;
    end else begin
      occupancy_q <= occupancy_q + OccW'(pipe_valid) - OccW'(out_valid_o && out_ready_i);
    end
  end

  // sticky flags of in-range elements
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      flag_invalid_o  <= 1'b0;
      flag_overflow_o <= 1'b0;
    end else if (start_i) begin
      flag_invalid_o  <= 1'b0;
      flag_overflow_o <= 1'b0;
    end else begin
      if ((|p1_invalid32) || (|p2_invalid32) || (|p1_invalid64) || (|p2_invalid64)) begin
        flag_invalid_o <= 1'b1;
      end
      if ((|p1_overflow32) || (|p2_overflow32) || (|p1_overflow64) || (|p2_overflow64)) begin
        flag_overflow_o <= 1'b1;
      end
    end
  end

  assign busy_o = (occupancy_q != '0) || pend_valid || req_valid_q;

`ifndef SYNTHESIS
  property p_out_room;
    @(posedge clk_i) disable iff (!rst_ni || clear) out_push |-> out_in_ready;
  endproperty
  assert property (p_out_room);

  property p_req_hold;
    @(posedge clk_i) disable iff (!rst_ni || clear)
    rd_req_valid_o && !rd_req_ready_i |=> rd_req_valid_o && $stable(
        rd_req_o
    );
  endproperty
  assert property (p_req_hold);

  property p_rsp_expected;
    @(posedge clk_i) disable iff (!rst_ni || clear) rd_rsp_valid_i |-> pend_valid;
  endproperty
  assert property (p_rsp_expected);

  property p_one_tap;
    @(posedge clk_i) disable iff (!rst_ni || clear) !(out_valid32 && out_valid64);
  endproperty
  assert property (p_one_tap);

  property p_lanes_agree;
    @(posedge clk_i) disable iff (!rst_ni || clear)
    out_valid32 && !int8 |-> p2_valid32 == out_meta.in_range;
  endproperty
  assert property (p_lanes_agree);
`endif

endmodule
