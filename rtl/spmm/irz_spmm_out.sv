module irz_spmm_out #(
    parameter  int unsigned TagW   = 37,
    localparam int unsigned Rows   = 4,
    localparam int unsigned PieceW = 256
) (
    input  logic                                      clk_i,
    input  logic                                      rst_ni,
    input  logic                                      cmd_start_i,
    // only the opcode, type, dimensions, C and ldc are used here
    // verilator lint_off UNUSEDSIGNAL
    input  irz_pkg::irz_cmd_t                         cmd_i,
    // verilator lint_on UNUSEDSIGNAL
    input  logic                                      kill_i,
    input  logic                                      fp64_i,
    input  logic                                      beta_zero_i,
    output logic                                      idle_o,
    // drained C blocks from irz_accum (SPMM drain mode)
    input  logic                                      cblk_valid_i,
    output logic                                      cblk_ready_o,
    input  irz_pkg::irz_gemm_cblk_t                   cblk_i,
    // RdYOld
    output logic                                      rd_req_valid_o,
    input  logic                                      rd_req_ready_i,
    output irz_pkg::irz_rd_req_t                      rd_req_o,
    input  logic                                      rd_rsp_valid_i,
    output logic                                      rd_rsp_ready_o,
    input  irz_pkg::irz_rd_rsp_t                      rd_rsp_i,
    // shared scaling lanes, one group per element row
    output logic                                      lane_valid_o,
    output logic                    [  Rows-1:0][3:0] lane_go_o,
    output logic                    [PieceW-1:0]      lane_sum_o    [Rows],
    output logic                    [PieceW-1:0]      lane_old_o    [Rows],
    output logic                    [  TagW-1:0]      lane_tag_o,
    input  logic                                      lanes_busy_i,
    input  logic                                      res_valid_i,
    input  logic                    [  TagW-1:0]      res_tag_i,
    input  logic                    [PieceW-1:0]      res_i         [Rows],
    // WrSpmvY
    output logic                                      wr_valid_o,
    input  logic                                      wr_ready_i,
    output irz_pkg::irz_wr_beat_t                     wr_o
);

  import irz_pkg::*;

  localparam int unsigned RowDepth = 6;
  localparam int unsigned CreditW = $clog2(RowDepth + 1);
  // n elements of up to 8 bytes, and a carry for the offset in the first beat
  localparam int unsigned BytesW = DimW + 4;
  localparam int unsigned RowCountW = BlkDimW + 1;
  localparam int unsigned OffsetW = $clog2(BeatBytes);
  localparam int unsigned EndW = OffsetW + 1;
  localparam int unsigned SliceW = $clog2(Rows);
  localparam logic [SliceW-1:0] LastSlice = SliceW'(Rows - 1);
  localparam int unsigned SetupCycles = 3;
  localparam int unsigned SetupW = $clog2(SetupCycles + 1);

  // command mode, held from start
  logic clear;
  logic active_q;
  logic [BlkDimW-1:0] last_row_q;
  logic [BlkDimW-1:0] last_col_q;
  logic [3:0] row_tail_q;
  logic [3:0] col_tail_q;
  logic [2:0] tail_cols_q;
  logic [SetupW-1:0] setup_q;
  logic running;
  logic done_rows_q;
  logic finished;

  assign clear = cmd_start_i | kill_i;

  function automatic logic [3:0] tail_mask(logic [1:0] rest);
    return (rest == 2'd0) ? 4'hF : 4'((5'd1 << rest) - 5'd1);
  endfunction

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      active_q <= 1'b0;
      setup_q  <= '0;
    end else if (kill_i) begin
      active_q <= 1'b0;
      setup_q  <= '0;
    end else if (cmd_start_i) begin
      active_q <= (irz_opcode_e'(cmd_i.desc.opcode) == OpSpmm);
      setup_q  <= SetupW'(SetupCycles);
    end else begin
      if (setup_q != '0) begin
        setup_q <= setup_q - 1'b1;
      end
      if (finished) begin
        active_q <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (cmd_start_i) begin
      last_row_q  <= cmd_i.mb - 1'b1;
      last_col_q  <= cmd_i.nb - 1'b1;
      row_tail_q  <= tail_mask(cmd_i.desc.m[1:0]);
      col_tail_q  <= tail_mask(cmd_i.desc.n[1:0]);
      tail_cols_q <= (cmd_i.desc.n[1:0] == 2'd0) ? 3'd4 : {1'b0, cmd_i.desc.n[1:0]};
    end
  end

  assign running = active_q & (setup_q == '0);

  // row bases of the first block row, C + o i ldc, and the step to the next block row
  axi_addr_t c_base;
  axi_addr_t stride;
  axi_addr_t base_q[Rows];
  axi_addr_t step_q;
  logic [BytesW-1:0] row_bytes_q;
  logic [RowCountW-1:0] walk_rows_q[Rows];
  logic setup_done;

  assign c_base = desc_out(cmd_i.desc);
  assign stride = AxiAddrW'(cmd_i.desc.ldc) << elem_shift_out(irz_dtype_e'(cmd_i.desc.dtype));
  assign setup_done = active_q & (setup_q == SetupW'(1)) & ~clear;

  always_ff @(posedge clk_i) begin
    if (setup_q == SetupW'(SetupCycles)) begin
      base_q[0] <= c_base;
      base_q[1] <= c_base + stride;
      base_q[2] <= c_base + (stride << 1);
      step_q <= stride << 2;
      row_bytes_q <= BytesW'(cmd_i.desc.n) << elem_shift_out(irz_dtype_e'(cmd_i.desc.dtype));
      for (int r = 0; r < Rows; r++) begin
        walk_rows_q[r] <= RowCountW'((33'(cmd_i.desc.m) + 33'd3 - 33'(r)) >> 2);
      end
    end
    if (setup_q == SetupW'(SetupCycles - 1)) begin
      base_q[3] <= base_q[1] + (stride << 1);
    end
  end

  // issue: one block of 4-byte elements per cycle, an fp64 block as four row slices
  logic is_row_end;
  logic [Rows-1:0] rows_in;
  logic [3:0] cols_in;
  logic [SliceW-1:0] slice_q;
  logic [Rows-1:0] part;
  logic [EndW-1:0] piece_bytes;
  logic [OffsetW-1:0] offset_q[Rows];
  logic [OffsetW-1:0] row_offset_q[Rows];
  logic [EndW-1:0] piece_end[Rows];
  logic [Rows-1:0] open_used_q;
  logic [Rows-1:0] push;
  logic [CreditW-1:0] credit_q[Rows];
  logic [Rows-1:0] credit_ok;
  logic [Rows-1:0] old_ready;
  logic [Rows-1:0] queue_pop;
  logic last_slice;
  logic fire;

  logic [AccBlockW-1:0] cblk_sum;

  assign is_row_end = cblk_i.row_end;
  assign cblk_sum = cblk_i.sum;
  assign rows_in = (cblk_i.row == last_row_q) ? row_tail_q : 4'hF;
  assign cols_in = (cblk_i.col == last_col_q) ? col_tail_q : 4'hF;
  assign piece_bytes = (cblk_i.col == last_col_q) ? (EndW'(tail_cols_q) << (fp64_i ? 3 : 2)) :
      (fp64_i ? EndW'(32) : EndW'(16));
  assign part = is_row_end ? '0 : (fp64_i ? (rows_in & (Rows'(1) << slice_q)) : rows_in);
  assign last_slice = is_row_end | ~fp64_i | (slice_q == LastSlice);

  for (genvar r = 0; r < Rows; r++) begin : g_issue_row
    assign piece_end[r] = EndW'(offset_q[r]) + piece_bytes;
    assign push[r] = is_row_end ? open_used_q[r] : (part[r] & piece_end[r][OffsetW]);
    assign credit_ok[r] = ~push[r] | (credit_q[r] < CreditW'(RowDepth));
  end

  assign fire = running & cblk_valid_i & (&credit_ok) & (beta_zero_i | (&old_ready));
  assign cblk_ready_o = fire & last_slice;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      slice_q <= '0;
      open_used_q <= '0;
      done_rows_q <= 1'b0;
      for (int r = 0; r < Rows; r++) begin
        offset_q[r] <= '0;
        row_offset_q[r] <= '0;
        credit_q[r] <= '0;
      end
    end else if (clear) begin
      slice_q <= '0;
      open_used_q <= '0;
      done_rows_q <= 1'b0;
      for (int r = 0; r < Rows; r++) begin
        credit_q[r] <= '0;
      end
    end else begin
      if (setup_done) begin
        for (int r = 0; r < Rows; r++) begin
          offset_q[r] <= base_q[r][OffsetW-1:0];
          row_offset_q[r] <= base_q[r][OffsetW-1:0];
        end
      end
      if (fire) begin
        slice_q <= last_slice ? '0 : slice_q + 1'b1;
        if (is_row_end) begin
          open_used_q <= '0;
          done_rows_q <= (cblk_i.row == last_row_q);
          for (int r = 0; r < Rows; r++) begin
            offset_q[r] <= row_offset_q[r] + step_q[OffsetW-1:0];
            row_offset_q[r] <= row_offset_q[r] + step_q[OffsetW-1:0];
          end
        end else begin
          for (int r = 0; r < Rows; r++) begin
            if (part[r]) begin
              offset_q[r] <= offset_q[r] + (fp64_i ? OffsetW'(32) : OffsetW'(16));
              open_used_q[r] <= (piece_end[r][OffsetW-1:0] != '0);
            end
          end
        end
      end
      for (int r = 0; r < Rows; r++) begin
        credit_q[r] <= credit_q[r] + CreditW'(fire & push[r]) - CreditW'(queue_pop[r]);
      end
    end
  end

  // old C
  logic old_busy;
  logic [PieceW-1:0] old_piece[Rows];
  logic [OffsetW-1:0] old_offset[Rows];
  logic [EndW-1:0] old_end[Rows];

  for (genvar r = 0; r < Rows; r++) begin : g_old_args
    assign old_offset[r] = offset_q[r];
    assign old_end[r] = piece_end[r];
  end

  irz_spmm_out_read_c u_read_c (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .clear_i       (clear),
      .start_i       (setup_done & ~beta_zero_i),
      .base_i        (base_q),
      .step_i        (step_q),
      .bytes_i       (row_bytes_q),
      .rows_i        (walk_rows_q),
      .busy_o        (old_busy),
      .rd_req_valid_o(rd_req_valid_o),
      .rd_req_ready_i(rd_req_ready_i),
      .rd_req_o      (rd_req_o),
      .rd_rsp_valid_i(rd_rsp_valid_i),
      .rd_rsp_ready_o(rd_rsp_ready_o),
      .rd_rsp_i      (rd_rsp_i),
      .need_i        (beta_zero_i ? '0 : part),
      .offset_i      (old_offset),
      .end_i         (old_end),
      .ready_o       (old_ready),
      .take_i        (fire & ~beta_zero_i),
      .row_end_i     (is_row_end),
      .piece_o       (old_piece)
  );

  // lane inputs, and a tag that follows them
  typedef struct packed {
    logic                         row_end;
    logic [Rows-1:0]              part;
    logic [3:0]                   cols;
    logic [Rows-1:0]              push;
    logic [Rows-1:0][OffsetW-1:0] offset;
  } token_t;

  token_t token;

  if (TagW < $bits(token_t)) begin : gen_tag_check
    $error("irz_spmm_out: the lane tag cannot hold the piece token");
  end

  always_comb begin
    token.row_end = is_row_end;
    token.part = part;
    token.cols = cols_in;
    token.push = push;
    for (int r = 0; r < Rows; r++) begin
      token.offset[r] = offset_q[r];
    end
  end

  assign lane_valid_o = fire;
  assign lane_tag_o   = TagW'(token);

  always_comb begin
    for (int r = 0; r < Rows; r++) begin
      if (fp64_i) begin
        lane_go_o[r]  = (fire && r == 0 && part != '0) ? cols_in : '0;
        lane_sum_o[r] = cblk_sum[PieceW*slice_q+:PieceW];
        lane_old_o[r] = old_piece[slice_q];
      end else begin
        lane_go_o[r]  = (fire && part[r]) ? cols_in : '0;
        lane_sum_o[r] = PieceW'(cblk_sum[(PieceW/2)*r+:PieceW/2]);
        lane_old_o[r] = old_piece[r];
      end
    end
  end

  // scaled pieces, group 0 also carries the fp64 slices
  token_t out_token;
  logic [PieceW-1:0] out_piece[Rows];

  assign out_token = token_t'(res_tag_i[$bits(token_t)-1:0]);

  for (genvar r = 0; r < Rows; r++) begin : g_out_piece
    assign out_piece[r] = fp64_i ? res_i[0] : res_i[r];
  end

  logic [OffsetW-1:0] out_offset[Rows];
  logic pack_busy;

  for (genvar r = 0; r < Rows; r++) begin : g_out_offset
    assign out_offset[r] = out_token.offset[r];
  end

  irz_spmm_out_pack #(
      .RowDepth(RowDepth)
  ) u_pack (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .clear_i     (clear),
      .fp64_i      (fp64_i),
      .start_i     (setup_done),
      .base_i      (base_q),
      .step_i      (step_q),
      .in_valid_i  (res_valid_i),
      .in_row_end_i(out_token.row_end),
      .in_part_i   (out_token.part),
      .in_offset_i (out_offset),
      .in_cols_i   (out_token.cols),
      .in_push_i   (out_token.push),
      .in_piece_i  (out_piece),
      .pop_o       (queue_pop),
      .busy_o      (pack_busy),
      .wr_valid_o  (wr_valid_o),
      .wr_ready_i  (wr_ready_i),
      .wr_o        (wr_o)
  );

  assign finished = done_rows_q & ~lanes_busy_i & ~pack_busy & ~old_busy;
  assign idle_o   = ~active_q;

`ifndef SYNTHESIS
  logic cblk_waiting_q;
  irz_gemm_cblk_t cblk_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cblk_waiting_q <= 1'b0;
    end else begin
      cblk_waiting_q <= cblk_valid_i & ~cblk_ready_o & ~clear;
    end
  end

  always_ff @(posedge clk_i) begin
    cblk_q <= cblk_i;
  end

  cblk_hold_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni || clear)
      cblk_waiting_q |-> cblk_valid_i && cblk_i == cblk_q);
  cblk_while_running_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni || clear)
      cblk_valid_i |-> active_q && !done_rows_q);
  cblk_one_kind_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni || clear)
      cblk_valid_i |-> cblk_i.block != cblk_i.row_end);
  cblk_inside_c_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni || clear)
      cblk_valid_i |-> cblk_i.row <= last_row_q && (cblk_i.row_end || cblk_i.col <= last_col_q));
  for (genvar r = 0; r < Rows; r++) begin : g_credit_sva
    credit_bound_a :
    assert property (@(posedge clk_i) disable iff (!rst_ni || clear)
        credit_q[r] <= CreditW'(RowDepth));
  end
  no_idle_with_work_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni || kill_i)
      idle_o |-> !wr_valid_o && !rd_req_valid_o && !lane_valid_o);
`endif

endmodule
