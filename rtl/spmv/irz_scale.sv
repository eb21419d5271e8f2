module irz_scale (
    input  logic                      clk_i,
    input  logic                      rst_ni,
    input  logic                      cmd_start_i,
    input  irz_pkg::irz_cmd_t         cmd_i,
    input  logic                      kill_i,
    output logic                      busy_o,
    output logic                      flag_invalid_o,
    output logic                      flag_overflow_o,
    // finished spmv block rows
    input  logic                      row_valid_i,
    output logic                      row_ready_o,
    input  irz_pkg::irz_spmv_rowvec_t row_i,
    // drained spmm c blocks
    input  logic                      cblk_valid_i,
    output logic                      cblk_ready_o,
    input  irz_pkg::irz_gemm_cblk_t   cblk_i,
    // RdYOld
    output logic                      rd_req_valid_o,
    input  logic                      rd_req_ready_i,
    output irz_pkg::irz_rd_req_t      rd_req_o,
    input  logic                      rd_rsp_valid_i,
    output logic                      rd_rsp_ready_o,
    input  irz_pkg::irz_rd_rsp_t      rd_rsp_i,
    // WrSpmvY
    output logic                      wr_valid_o,
    input  logic                      wr_ready_i,
    output irz_pkg::irz_wr_beat_t     wr_o
);

  import irz_pkg::*;

  localparam int unsigned Groups = 4;
  localparam int unsigned PieceW = 256;
  // the spmm piece token, which is wider than a block row
  localparam int unsigned TagW = 37;
  localparam int unsigned Lat32 = 1 + Fp32AddStages + Fp32MulStages + Fp32AddStages;
  localparam int unsigned Lat64 = 1 + Fp64AddStages + Fp64MulStages + Fp64AddStages;

  // command mode, held from start
  logic clear;
  logic spmm_q;
  logic fp64_q;
  logic int8_q;
  logic beta_zero_q;
  logic [63:0] alpha_q;
  logic [63:0] beta_q;
  logic [63:0] cmd_beta;

  assign clear = cmd_start_i | kill_i;
  assign cmd_beta = desc_beta(cmd_i.desc);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      spmm_q <= 1'b0;
      fp64_q <= 1'b0;
      int8_q <= 1'b0;
      beta_zero_q <= 1'b0;
    end else if (cmd_start_i) begin
      spmm_q <= (irz_opcode_e'(cmd_i.desc.opcode) == OpSpmm);
      fp64_q <= (irz_dtype_e'(cmd_i.desc.dtype) == TypeFp64);
      int8_q <= (irz_dtype_e'(cmd_i.desc.dtype) == TypeInt8);
      case (irz_dtype_e'(cmd_i.desc.dtype))
        TypeFp64: beta_zero_q <= (cmd_beta[62:0] == '0);
        TypeInt8: beta_zero_q <= (cmd_beta[31:0] == '0);
        default:  beta_zero_q <= (cmd_beta[30:0] == '0);
      endcase
    end
  end

  always_ff @(posedge clk_i) begin
    if (cmd_start_i) begin
      alpha_q <= desc_alpha(cmd_i.desc);
      beta_q  <= cmd_beta;
    end
  end

  // spmv rows
  logic spmv_busy;
  logic spmv_rd_req_valid;
  irz_rd_req_t spmv_rd_req;
  logic spmv_rd_rsp_ready;
  logic spmv_lane_valid;
  logic [3:0] spmv_lane_go;
  logic [PieceW-1:0] spmv_lane_sum;
  logic [PieceW-1:0] spmv_lane_old;
  logic [TagW-1:0] spmv_lane_tag;
  logic scaled_valid;
  logic scaled_ready;
  irz_spmv_rowvec_t scaled;
  logic ywrite_busy;
  logic y_wr_valid;
  irz_wr_beat_t y_wr;

  // lane results
  logic res_valid;
  logic [TagW-1:0] res_tag;
  logic [PieceW-1:0] res[Groups];
  logic lanes_busy;

  irz_spmv_scale #(
      .TagW(TagW)
  ) u_spmv (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .clear_i       (clear),
      .cmd_i         (cmd_i),
      .fp64_i        (fp64_q),
      .beta_zero_i   (beta_zero_q),
      .busy_o        (spmv_busy),
      .in_valid_i    (row_valid_i),
      .in_ready_o    (row_ready_o),
      .in_i          (row_i),
      .rd_req_valid_o(spmv_rd_req_valid),
      .rd_req_ready_i(rd_req_ready_i && !spmm_q),
      .rd_req_o      (spmv_rd_req),
      .rd_rsp_valid_i(rd_rsp_valid_i && !spmm_q),
      .rd_rsp_ready_o(spmv_rd_rsp_ready),
      .rd_rsp_i      (rd_rsp_i),
      .lane_valid_o  (spmv_lane_valid),
      .lane_go_o     (spmv_lane_go),
      .lane_sum_o    (spmv_lane_sum),
      .lane_old_o    (spmv_lane_old),
      .lane_tag_o    (spmv_lane_tag),
      .res_valid_i   (res_valid && !spmm_q),
      .res_tag_i     (res_tag),
      .res_i         (res[0]),
      .out_valid_o   (scaled_valid),
      .out_ready_i   (scaled_ready),
      .out_o         (scaled)
  );

  irz_spmv_ywrite u_ywrite (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .start_i   (cmd_start_i),
      .kill_i    (kill_i),
      .cmd_i     (cmd_i),
      .busy_o    (ywrite_busy),
      .in_valid_i(scaled_valid),
      .in_ready_o(scaled_ready),
      .in_i      (scaled),
      .wr_valid_o(y_wr_valid),
      .wr_ready_i(wr_ready_i && !spmm_q),
      .wr_o      (y_wr)
  );

  // spmm c blocks
  logic spmm_idle;
  logic spmm_rd_req_valid;
  irz_rd_req_t spmm_rd_req;
  logic spmm_rd_rsp_ready;
  logic spmm_lane_valid;
  logic [Groups-1:0][3:0] spmm_lane_go;
  logic [PieceW-1:0] spmm_lane_sum[Groups];
  logic [PieceW-1:0] spmm_lane_old[Groups];
  logic [TagW-1:0] spmm_lane_tag;
  logic c_wr_valid;
  irz_wr_beat_t c_wr;

  irz_spmm_out #(
      .TagW(TagW)
  ) u_spmm (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .cmd_start_i   (cmd_start_i),
      .cmd_i         (cmd_i),
      .kill_i        (kill_i),
      .fp64_i        (fp64_q),
      .beta_zero_i   (beta_zero_q),
      .idle_o        (spmm_idle),
      .cblk_valid_i  (cblk_valid_i),
      .cblk_ready_o  (cblk_ready_o),
      .cblk_i        (cblk_i),
      .rd_req_valid_o(spmm_rd_req_valid),
      .rd_req_ready_i(rd_req_ready_i && spmm_q),
      .rd_req_o      (spmm_rd_req),
      .rd_rsp_valid_i(rd_rsp_valid_i && spmm_q),
      .rd_rsp_ready_o(spmm_rd_rsp_ready),
      .rd_rsp_i      (rd_rsp_i),
      .lane_valid_o  (spmm_lane_valid),
      .lane_go_o     (spmm_lane_go),
      .lane_sum_o    (spmm_lane_sum),
      .lane_old_o    (spmm_lane_old),
      .lane_tag_o    (spmm_lane_tag),
      .lanes_busy_i  (lanes_busy),
      .res_valid_i   (res_valid && spmm_q),
      .res_tag_i     (res_tag),
      .res_i         (res),
      .wr_valid_o    (c_wr_valid),
      .wr_ready_i    (wr_ready_i && spmm_q),
      .wr_o          (c_wr)
  );

  // shared channels
  assign rd_req_valid_o = spmm_q ? spmm_rd_req_valid : spmv_rd_req_valid;
  assign rd_req_o = spmm_q ? spmm_rd_req : spmv_rd_req;
  assign rd_rsp_ready_o = spmm_q ? spmm_rd_rsp_ready : spmv_rd_rsp_ready;
  assign wr_valid_o = spmm_q ? c_wr_valid : y_wr_valid;
  assign wr_o = spmm_q ? c_wr : y_wr;

  // lane inputs, registered
  logic lane_valid;
  logic [Groups-1:0][3:0] lane_go;
  logic [TagW-1:0] lane_tag;
  logic [Groups-1:0][3:0] go_q;
  logic [PieceW-1:0] sum_q[Groups];
  logic [PieceW-1:0] old_q[Groups];

  assign lane_valid = spmm_q ? spmm_lane_valid : spmv_lane_valid;
  assign lane_go = spmm_q ? spmm_lane_go : {{(Groups - 1) * 4{1'b0}}, spmv_lane_go};
  assign lane_tag = spmm_q ? spmm_lane_tag : spmv_lane_tag;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      go_q <= '0;
    end else if (clear) begin
      go_q <= '0;
    end else begin
      go_q <= lane_go;
    end
  end

  always_ff @(posedge clk_i) begin
    if (lane_valid) begin
      sum_q[0] <= spmm_q ? spmm_lane_sum[0] : spmv_lane_sum;
      old_q[0] <= spmm_q ? spmm_lane_old[0] : spmv_lane_old;
      for (int g = 1; g < Groups; g++) begin
        sum_q[g] <= spmm_lane_sum[g];
        old_q[g] <= spmm_lane_old[g];
      end
    end
  end

  // lane groups, group 0 also carries fp64 and every spmv row
  logic [Groups-1:0] lane_invalid;
  logic [Groups-1:0] lane_overflow;

  for (genvar g = 0; g < Groups; g++) begin : gen_group
    irz_scale_lanes #(
        .HasFp64(g == 0)
    ) u_lanes (
        .clk_i      (clk_i),
        .rst_ni     (rst_ni),
        .clear_i    (clear),
        .fp64_i     (fp64_q),
        .int8_i     (int8_q),
        .beta_zero_i(beta_zero_q),
        .alpha_i    (alpha_q),
        .beta_i     (beta_q),
        .go_i       (go_q[g]),
        .sum_i      (sum_q[g]),
        .old_i      (old_q[g]),
        .result_o   (res[g]),
        .invalid_o  (lane_invalid[g]),
        .overflow_o (lane_overflow[g])
    );
  end

  // tags follow the lanes
  logic [Lat64-1:0] tag_valid_q;
  logic [TagW-1:0] tag_q[Lat64];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tag_valid_q <= '0;
    end else if (clear) begin
      tag_valid_q <= '0;
    end else begin
      tag_valid_q <= {tag_valid_q[Lat64-2:0], lane_valid};
    end
  end

  always_ff @(posedge clk_i) begin
    tag_q[0] <= lane_tag;
    for (int s = 1; s < Lat64; s++) begin
      tag_q[s] <= tag_q[s-1];
    end
  end

  assign res_valid  = fp64_q ? tag_valid_q[Lat64-1] : tag_valid_q[Lat32-1];
  assign res_tag    = fp64_q ? tag_q[Lat64-1] : tag_q[Lat32-1];
  assign lanes_busy = (tag_valid_q != '0);

  // sticky flags of the elements written
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      flag_invalid_o  <= 1'b0;
      flag_overflow_o <= 1'b0;
    end else if (cmd_start_i) begin
      flag_invalid_o  <= 1'b0;
      flag_overflow_o <= 1'b0;
    end else if (res_valid && !kill_i) begin
      flag_invalid_o  <= flag_invalid_o | (|lane_invalid);
      flag_overflow_o <= flag_overflow_o | (|lane_overflow);
    end
  end

  assign busy_o = spmv_busy || ywrite_busy || !spmm_idle || lanes_busy;

`ifndef SYNTHESIS
  spmv_quiet_in_spmm_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni || cmd_start_i)
      spmm_q |-> !spmv_rd_req_valid && !y_wr_valid && !spmv_lane_valid);
  spmm_quiet_in_spmv_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni || cmd_start_i)
      !spmm_q |-> !spmm_rd_req_valid && !c_wr_valid && !spmm_lane_valid && !cblk_valid_i);
  go_only_with_valid_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni || clear) lane_go != '0 |-> lane_valid);
`endif

endmodule
