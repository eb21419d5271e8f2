module irz_convert_csr_pass #(
    parameter int unsigned BeatsW = 36,
    parameter int unsigned EmitDepth = 64,
    parameter type emit_pass_t = logic
) (
    input  logic                                clk_i,
    input  logic                                rst_ni,
    input  logic                                clear_i,
    // dimensions, type and source bases are used here
    /* verilator lint_off UNUSEDSIGNAL */
    input  irz_pkg::irz_cmd_t                   cmd_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                                row_valid_i,
    output logic                                row_ready_o,
    input  irz_pkg::irz_spmv_row_t              row_i,
    output logic                                idx_valid_o,
    input  logic                                idx_ready_i,
    output irz_pkg::axi_addr_t                  idx_addr_o,
    output logic                   [BeatsW-1:0] idx_beats_o,
    output logic                                val_valid_o,
    input  logic                                val_ready_i,
    output irz_pkg::axi_addr_t                  val_addr_o,
    output logic                   [BeatsW-1:0] val_beats_o,
    output logic                                val_stride_o,
    output logic                                emit_valid_o,
    input  logic                                emit_ready_i,
    output emit_pass_t                          emit_o,
    output logic                                busy_o
);

  import irz_pkg::*;

  localparam int unsigned QueueDepth = 2;

  typedef struct packed {
    axi_addr_t         addr;
    logic [BeatsW-1:0] beats;
    logic              stride;
  } fetch_t;

  irz_dtype_e                            dtype;
  logic       [             BlkDimW-1:0] last_row_q;
  logic       [                     2:0] edge_rows_q;

  // block row being split into element rows
  logic                                  cur_valid_q;
  logic       [             BlkIdxW-1:0] cur_count_q;
  logic       [                     1:0] cur_first_low_q;
  logic       [                     2:0] cur_rows_q;
  logic       [                     1:0] cur_r_q;
  axi_addr_t                             cur_idx_addr_q;
  axi_addr_t                             cur_val_lo_q;
  axi_addr_t                             cur_val_hi_q;

  logic                                  idx_push_ready;
  logic                                  val_push_ready;
  logic                                  emit_push_ready;
  logic                                  push;
  logic                                  last_pass;
  logic                                  load;
  logic                                  empty_row;
  logic       [                     5:0] block_shift;
  fetch_t                                idx_fetch;
  fetch_t                                val_fetch;
  // index fetches are never strided
  /* verilator lint_off UNUSEDSIGNAL */
  fetch_t                                idx_head;
  /* verilator lint_on UNUSEDSIGNAL */
  fetch_t                                val_head;
  emit_pass_t                            emit_push;
  logic       [                     3:0] first_lane;
  /* verilator lint_off UNUSEDSIGNAL */
  logic       [$clog2(QueueDepth+1)-1:0] idx_count;
  logic       [$clog2(QueueDepth+1)-1:0] val_count;
  logic       [ $clog2(EmitDepth+1)-1:0] emit_count;
  /* verilator lint_on UNUSEDSIGNAL */

  assign dtype = irz_dtype_e'(cmd_i.desc.dtype);

  // the command is stable while it runs, and the first row comes long after its row pointers are
  // read, so these follow the command one cycle late
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      last_row_q  <= '0;
      edge_rows_q <= 3'd4;
    end else begin
      last_row_q  <= cmd_i.mb - 1'b1;
      edge_rows_q <= (cmd_i.desc.m[1:0] == 2'd0) ? 3'd4 : {1'b0, cmd_i.desc.m[1:0]};
    end
  end

  always_comb begin
    case (dtype)
      TypeFp64: block_shift = 6'd7;
      TypeFp32: block_shift = 6'd6;
      TypeBf16: block_shift = 6'd5;
      default:  block_shift = 6'd4;
    endcase
  end

  // one pass per element row, pushed to both requesters and the emitter at once
  assign push = cur_valid_q && idx_push_ready && val_push_ready && emit_push_ready;
  assign last_pass = ({1'b0, cur_r_q} + 3'd1) == cur_rows_q;
  assign load = !cur_valid_q || (push && last_pass);
  assign row_ready_o = load;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cur_valid_q <= 1'b0;
      cur_r_q <= '0;
    end else if (clear_i) begin
      cur_valid_q <= 1'b0;
      cur_r_q <= '0;
    end else if (load) begin
      cur_valid_q <= row_valid_i;
      cur_r_q <= '0;
    end else if (push) begin
      cur_r_q <= cur_r_q + 1'b1;
    end
  end

  always_ff @(posedge clk_i) begin
    if (load && row_valid_i) begin
      cur_count_q <= row_i.count;
      cur_first_low_q <= row_i.first[1:0];
      cur_rows_q <= (row_i.row == last_row_q) ? edge_rows_q : 3'd4;
      cur_idx_addr_q <= cmd_i.desc.a_colidx + {29'd0, row_i.first, 2'd0};
      cur_val_lo_q <= cmd_i.desc.a_values + (64'(row_i.first) << block_shift);
      cur_val_hi_q <= cmd_i.desc.a_values + {24'd0, row_i.first, 7'd64};
    end
  end

  // index beats
  assign empty_row = (cur_count_q == '0);
  assign first_lane = cur_idx_addr_q[5:2];
  assign idx_fetch.addr = {cur_idx_addr_q[AxiAddrW-1:6], 6'd0};
  assign idx_fetch.beats = empty_row ? '0 :
      (BeatsW'(first_lane) + BeatsW'(cur_count_q) + BeatsW'(15)) >> 4;
  assign idx_fetch.stride = 1'b0;

  // value beats, one request per block for FP64
  always_comb begin
    val_fetch.addr   = cur_val_lo_q;
    val_fetch.stride = 1'b0;
    case (dtype)
      TypeFp64: begin
        val_fetch.addr   = cur_r_q[1] ? cur_val_hi_q : cur_val_lo_q;
        val_fetch.beats  = BeatsW'(cur_count_q);
        val_fetch.stride = 1'b1;
      end
      TypeFp32: val_fetch.beats = BeatsW'(cur_count_q);
      TypeBf16:
      val_fetch.beats = (BeatsW'(cur_first_low_q[0]) + BeatsW'(cur_count_q) + BeatsW'(1)) >> 1;
      default:
      val_fetch.beats = (BeatsW'(cur_first_low_q) + BeatsW'(cur_count_q) + BeatsW'(3)) >> 2;
    endcase
    if (empty_row) begin
      val_fetch.beats = '0;
    end
  end

  always_comb begin
    emit_push = '0;
    emit_push.count = cur_count_q;
    emit_push.r = cur_r_q;
    emit_push.lane = first_lane;
    emit_push.slot = (dtype == TypeBf16) ? {1'b0, cur_first_low_q[0]} : cur_first_low_q;
    emit_push.idx_addr = cur_idx_addr_q;
  end

  irz_fifo #(
      .T    (fetch_t),
      .Depth(QueueDepth)
  ) u_idx_queue (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (clear_i),
      .in_valid_i (push),
      .in_ready_o (idx_push_ready),
      .in_data_i  (idx_fetch),
      .out_valid_o(idx_valid_o),
      .out_ready_i(idx_ready_i),
      .out_data_o (idx_head),
      .count_o    (idx_count)
  );

  irz_fifo #(
      .T    (fetch_t),
      .Depth(QueueDepth)
  ) u_val_queue (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (clear_i),
      .in_valid_i (push),
      .in_ready_o (val_push_ready),
      .in_data_i  (val_fetch),
      .out_valid_o(val_valid_o),
      .out_ready_i(val_ready_i),
      .out_data_o (val_head),
      .count_o    (val_count)
  );

  irz_fifo_ram #(
      .T    (emit_pass_t),
      .Depth(EmitDepth)
  ) u_emit_queue (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (clear_i),
      .in_valid_i (push),
      .in_ready_o (emit_push_ready),
      .in_data_i  (emit_push),
      .out_valid_o(emit_valid_o),
      .out_ready_i(emit_ready_i),
      .out_data_o (emit_o),
      .count_o    (emit_count)
  );

  assign idx_addr_o = idx_head.addr;
  assign idx_beats_o = idx_head.beats;
  assign val_addr_o = val_head.addr;
  assign val_beats_o = val_head.beats;
  assign val_stride_o = val_head.stride;

  assign busy_o = cur_valid_q || (idx_count != '0) || (val_count != '0) || (emit_count != '0);

`ifndef SYNTHESIS
  row_hold_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni || clear_i)
      row_valid_i && !row_ready_o |=> row_valid_i && $stable(
      row_i
  ));
  rows_in_block_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      cur_valid_q |-> (cur_rows_q != '0) && (cur_rows_q <= 3'd4) && ({1'b0, cur_r_q} < cur_rows_q));
  beats_for_blocks_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      push |-> ((cur_count_q == '0) == (idx_fetch.beats == '0)) &&
               ((cur_count_q == '0) == (val_fetch.beats == '0)));
`endif

endmodule
