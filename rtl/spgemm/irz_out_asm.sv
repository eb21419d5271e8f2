// the assembler has no sized structure, and it takes Cfg like every unit
/* verilator lint_off UNUSEDPARAM */
module irz_out_asm #(
    parameter irz_pkg::irz_cfg_t Cfg = irz_pkg::IrzDefaultCfg
) (
    /* verilator lint_on UNUSEDPARAM */
    input  logic                           clk_i,
    input  logic                           rst_ni,
    input  logic                           cmd_start_i,
    input  irz_pkg::irz_cmd_t              cmd_i,
    input  logic                           kill_i,
    output logic                           idle_o,
    input  logic                           cblk_valid_i,
    output logic                           cblk_ready_o,
    input  irz_pkg::irz_gemm_cblk_t        cblk_i,
    output logic                           wr_valid_o,
    input  logic                           wr_ready_i,
    output irz_pkg::irz_wr_beat_t          wr_o,
    output logic                    [63:0] count_o,
    output logic                           cap_overflow_o
);

  import irz_pkg::*;

  localparam int unsigned ValueDepth = 4;
  localparam int unsigned RowCountW = BlkDimW + 1;

  typedef enum logic [1:0] {
    SrcRowptr = 2'd0,
    SrcColidx = 2'd1,
    SrcValue  = 2'd2
  } source_e;

  // reset stage and command boundary
  logic     rst_n;
  logic     cmd_start;
  // opcode, type, cap, m and the output bases are used here
  // verilator lint_off UNUSEDSIGNAL
  irz_cmd_t cmd;
  // verilator lint_on UNUSEDSIGNAL
  logic     kill;

  irz_rst_stage u_rst_stage (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .rst_no(rst_n)
  );

  irz_cmd_reg u_cmd_reg (
      .clk_i      (clk_i),
      .rst_ni     (rst_n),
      .cmd_start_i(cmd_start_i),
      .cmd_i      (cmd_i),
      .kill_i     (kill_i),
      .cmd_start_o(cmd_start),
      .cmd_o      (cmd),
      .kill_o     (kill)
  );

  // command state
  logic                                    active_q;
  logic                                    gemm_q;
  logic                                    symbolic_q;
  logic                                    wide_q;
  logic                                    init_q;
  logic                                    finish_q;
  logic         [           RowCountW-1:0] rows_q;
  logic         [           RowCountW-1:0] rows_done_q;
  logic         [              CountW-1:0] count_q;
  logic         [              CountW-1:0] room_q;
  logic                                    room_left_q;
  logic                                    cap_overflow_q;
  axi_addr_t                               rowptr_addr_q;
  axi_addr_t                               colidx_addr_q;
  axi_addr_t                               value_addr_q;

  logic                                    is_gemm;
  logic                                    take;
  logic                                    keep;
  logic                                    need_value;
  logic                                    need_colidx;
  logic                                    need_rowptr;
  logic                                    can_take;

  // packers and value queue
  logic                                    rowptr_valid;
  logic                                    rowptr_ready;
  axi_addr_t                               rowptr_addr;
  logic         [                    63:0] rowptr_data;
  logic                                    colidx_ready;
  logic                                    value_push_ready;
  logic                                    value_valid;
  logic                                    value_pop;
  axi_addr_t                               value_head_addr;
  logic                                    value_head_wide;
  logic         [$clog2(ValueDepth+1)-1:0] value_count;
  logic                                    rowptr_drained;
  logic                                    colidx_drained;
  logic                                    rowptr_beat_valid;
  logic                                    rowptr_beat_ready;
  irz_wr_beat_t                            rowptr_beat;
  logic                                    colidx_beat_valid;
  logic                                    colidx_beat_ready;
  irz_wr_beat_t                            colidx_beat;
  logic                                    value_half_q;
  irz_wr_beat_t                            value_beat;
  logic         [           AccBlockW-1:0] value_sum;

  // output register
  logic                                    out_valid_q;
  irz_wr_beat_t                            out_q;
  logic                                    out_free;
  logic                                    out_load;
  source_e                                 source;

  assign is_gemm = (irz_opcode_e'(cmd.desc.opcode) == OpSpgemm) ||
                   (irz_opcode_e'(cmd.desc.opcode) == OpSymbolic);

  // one C record per cycle: a block or a row end
  assign keep = !symbolic_q && room_left_q;
  assign need_value = cblk_i.block && keep;
  assign need_colidx = cblk_i.block && keep;
  assign need_rowptr = cblk_i.row_end;
  assign can_take = active_q && !init_q && !kill &&
                    (!need_value || value_push_ready) &&
                    (!need_colidx || colidx_ready) &&
                    (!need_rowptr || rowptr_ready);
  assign cblk_ready_o = can_take;
  assign take = cblk_valid_i && can_take;

  // row pointer entry 0 goes out first
  assign rowptr_valid = active_q && !kill && (init_q || (cblk_valid_i && need_rowptr && can_take));
  assign rowptr_addr = rowptr_addr_q;
  assign rowptr_data = init_q ? 64'd0 : count_q;

  always_ff @(posedge clk_i or negedge rst_n) begin
    if (!rst_n) begin
      active_q       <= 1'b0;
      gemm_q         <= 1'b0;
      symbolic_q     <= 1'b0;
      wide_q         <= 1'b0;
      init_q         <= 1'b0;
      finish_q       <= 1'b0;
      rows_q         <= '0;
      rows_done_q    <= '0;
      count_q        <= '0;
      room_q         <= '0;
      room_left_q    <= 1'b0;
      cap_overflow_q <= 1'b0;
    end else if (cmd_start) begin
      active_q       <= is_gemm;
      gemm_q         <= irz_opcode_e'(cmd.desc.opcode) == OpSpgemm;
      symbolic_q     <= irz_opcode_e'(cmd.desc.opcode) == OpSymbolic;
      wide_q         <= irz_dtype_e'(cmd.desc.dtype) == TypeFp64;
      init_q         <= is_gemm;
      finish_q       <= 1'b0;
      rows_q         <= RowCountW'(cmd.mb);
      rows_done_q    <= '0;
      count_q        <= '0;
      room_q         <= cmd.desc.cap;
      room_left_q    <= cmd.desc.cap != '0;
      cap_overflow_q <= 1'b0;
    end else if (kill) begin
      active_q <= 1'b0;
      init_q   <= 1'b0;
      finish_q <= 1'b0;
    end else begin
      if (init_q && rowptr_ready) begin
        init_q <= 1'b0;
      end
      // the cap is compared here, a block at a time, and not on the count
      if (take && cblk_i.block) begin
        count_q <= count_q + 1'b1;
        if (room_left_q) begin
          room_q      <= room_q - 1'b1;
          room_left_q <= room_q != CountW'(1);
        end else if (gemm_q) begin
          cap_overflow_q <= 1'b1;
        end
      end
      if (take && cblk_i.row_end) begin
        rows_done_q <= rows_done_q + 1'b1;
      end
      if (active_q && !init_q && (rows_done_q == rows_q)) begin
        finish_q <= 1'b1;
      end
      if (finish_q && rowptr_drained && colidx_drained && (value_count == '0) && !out_valid_q) begin
        active_q <= 1'b0;
        finish_q <= 1'b0;
      end
    end
  end

  // running output addresses
  always_ff @(posedge clk_i) begin
    if (cmd_start) begin
      rowptr_addr_q <= cmd.desc.c_rowptr;
      colidx_addr_q <= cmd.desc.c_colidx;
      value_addr_q  <= cmd.desc.c_values;
    end else begin
      if (rowptr_valid && rowptr_ready) begin
        rowptr_addr_q <= rowptr_addr_q + 64'd8;
      end
      if (take && need_colidx) begin
        colidx_addr_q <= colidx_addr_q + 64'd4;
        value_addr_q  <= value_addr_q + (wide_q ? 64'd128 : 64'd64);
      end
    end
  end

  irz_out_pack #(
      .EntryBytes(8),
      .Region    (RegionOut0)
  ) u_rowptr (
      .clk_i        (clk_i),
      .rst_ni       (rst_n),
      .clear_i      (kill || cmd_start),
      .entry_valid_i(rowptr_valid),
      .entry_ready_o(rowptr_ready),
      .entry_addr_i (rowptr_addr),
      .entry_data_i (rowptr_data),
      .drain_i      (finish_q),
      .drained_o    (rowptr_drained),
      .beat_valid_o (rowptr_beat_valid),
      .beat_ready_i (rowptr_beat_ready),
      .beat_o       (rowptr_beat)
  );

  irz_out_pack #(
      .EntryBytes(4),
      .Region    (RegionOut1)
  ) u_colidx (
      .clk_i        (clk_i),
      .rst_ni       (rst_n),
      .clear_i      (kill || cmd_start),
      .entry_valid_i(cblk_valid_i && need_colidx && can_take),
      .entry_ready_o(colidx_ready),
      .entry_addr_i (colidx_addr_q),
      .entry_data_i (32'(cblk_i.col)),
      .drain_i      (finish_q),
      .drained_o    (colidx_drained),
      .beat_valid_o (colidx_beat_valid),
      .beat_ready_i (colidx_beat_ready),
      .beat_o       (colidx_beat)
  );

  // values, one or two beats per block
  irz_out_value_queue #(
      .Depth(ValueDepth)
  ) u_values (
      .clk_i      (clk_i),
      .rst_ni     (rst_n),
      .flush_i    (kill || cmd_start),
      .in_valid_i (cblk_valid_i && need_value && can_take),
      .in_ready_o (value_push_ready),
      .in_addr_i  (value_addr_q),
      .in_wide_i  (wide_q),
      .in_sum_i   (cblk_i.sum),
      .out_valid_o(value_valid),
      .out_ready_i(value_pop),
      .out_addr_o (value_head_addr),
      .out_wide_o (value_head_wide),
      .out_sum_o  (value_sum),
      .count_o    (value_count)
  );

  always_comb begin
    value_beat = '0;
    value_beat.addr = value_head_addr + (value_half_q ? 64'd64 : 64'd0);
    value_beat.len = '0;
    value_beat.region = RegionOut2;
    value_beat.data = value_half_q ? value_sum[AccBlockW-1:AxiDataW] : value_sum[AxiDataW-1:0];
    value_beat.strb = '1;
    value_beat.last = 1'b1;
  end

  // output arbitration, row pointers and indices ahead of values
  always_comb begin
    if (rowptr_beat_valid) begin
      source = SrcRowptr;
    end else if (colidx_beat_valid) begin
      source = SrcColidx;
    end else begin
      source = SrcValue;
    end
  end

  assign out_free = !out_valid_q || wr_ready_i;
  assign out_load = out_free && !kill && (rowptr_beat_valid || colidx_beat_valid || value_valid);
  assign rowptr_beat_ready = out_load && (source == SrcRowptr);
  assign colidx_beat_ready = out_load && (source == SrcColidx);
  assign value_pop = out_load && (source == SrcValue) && (!value_head_wide || value_half_q);

  always_ff @(posedge clk_i or negedge rst_n) begin
    if (!rst_n) begin
      out_valid_q  <= 1'b0;
      value_half_q <= 1'b0;
    end else if (kill || cmd_start) begin
      out_valid_q  <= 1'b0;
      value_half_q <= 1'b0;
    end else begin
      if (out_load) begin
        out_valid_q <= 1'b1;
      end else if (wr_ready_i) begin
        out_valid_q <= 1'b0;
      end
      if (out_load && (source == SrcValue) && value_head_wide) begin
        value_half_q <= !value_half_q;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (out_load) begin
      case (source)
        SrcRowptr: out_q <= rowptr_beat;
        SrcColidx: out_q <= colidx_beat;
        default:   out_q <= value_beat;
      endcase
    end
  end

  assign wr_valid_o = out_valid_q && !kill;
  assign wr_o = out_q;

  assign idle_o = !active_q;
  assign count_o = count_q;
  assign cap_overflow_o = cap_overflow_q;

`ifndef SYNTHESIS
  logic [BlkDimW-1:0] last_col_q;
  logic               row_open_q;

  always_ff @(posedge clk_i or negedge rst_n) begin
    if (!rst_n) begin
      row_open_q <= 1'b0;
      last_col_q <= '0;
    end else if (cmd_start || kill) begin
      row_open_q <= 1'b0;
    end else if (take) begin
      row_open_q <= cblk_i.block;
      if (cblk_i.block) begin
        last_col_q <= cblk_i.col;
      end
    end
  end

  cblk_hold_a :
  assert property (@(posedge clk_i) disable iff (!rst_n || kill)
      cblk_valid_i && !cblk_ready_o |=> cblk_valid_i && $stable(
      cblk_i
  ));
  wr_hold_a :
  assert property (@(posedge clk_i) disable iff (!rst_n || kill)
      wr_valid_o && !wr_ready_i |=> wr_valid_o && $stable(
      wr_o
  ));
  one_kind_a :
  assert property (@(posedge clk_i) disable iff (!rst_n)
      cblk_valid_i && active_q |-> cblk_i.block != cblk_i.row_end);
  rows_in_order_a :
  assert property (@(posedge clk_i) disable iff (!rst_n || kill)
      take |-> RowCountW'(cblk_i.row) == rows_done_q);
  columns_increase_a :
  assert property (@(posedge clk_i) disable iff (!rst_n || kill)
      take && cblk_i.block && row_open_q |-> cblk_i.col > last_col_q);
  no_rows_past_end_a :
  assert property (@(posedge clk_i) disable iff (!rst_n || kill) take |-> rows_done_q < rows_q);
  rowptr_never_decreases_a :
  assert property (@(posedge clk_i) disable iff (!rst_n || kill) !$past(
      cmd_start
  ) |-> count_q >= $past(
      count_q
  ));
  // the command register takes the next command a cycle before the count clears
  cap_overflow_matches_count_a :
  assert property (@(posedge clk_i) disable iff (!rst_n || cmd_start)
      cap_overflow_q == (gemm_q && count_q > cmd.desc.cap));
  room_left_matches_a :
  assert property (@(posedge clk_i) disable iff (!rst_n) room_left_q == (room_q != '0));
  nothing_past_cap_a :
  assert property (@(posedge clk_i) disable iff (!rst_n || kill)
      take && need_value |-> count_q < cmd.desc.cap);
`endif

endmodule
