// the buffer sizes are fixed here, and the unit takes Cfg like every unit
/* verilator lint_off UNUSEDPARAM */
module irz_convert_csr #(
    parameter irz_pkg::irz_cfg_t Cfg = irz_pkg::IrzDefaultCfg
) (
    /* verilator lint_on UNUSEDPARAM */
    input  logic                         clk_i,
    input  logic                         rst_ni,
    input  logic                         cmd_start_i,
    input  irz_pkg::irz_cmd_t            cmd_i,
    input  logic                         kill_i,
    output logic                         idle_o,
    output logic                         err_valid_o,
    output irz_pkg::irz_err_t            err_o,
    output logic                  [ 1:0] rd_req_valid_o,
    input  logic                  [ 1:0] rd_req_ready_i,
    output irz_pkg::irz_rd_req_t         rd_req_o      [2],
    input  logic                  [ 1:0] rd_rsp_valid_i,
    output logic                  [ 1:0] rd_rsp_ready_o,
    input  irz_pkg::irz_rd_rsp_t         rd_rsp_i      [2],
    output logic                  [ 1:0] wr_valid_o,
    input  logic                  [ 1:0] wr_ready_i,
    output irz_pkg::irz_wr_beat_t        wr_o          [2],
    output logic                  [63:0] count_o,
    output logic                         cap_overflow_o
);

  import irz_pkg::*;

  localparam int unsigned IdxBufBeats = 64;
  localparam int unsigned ValBufBeats = 256;
  localparam int unsigned RowptrBufBeats = 8;
  localparam int unsigned OrderDepth = IdxBufBeats + RowptrBufBeats;
  localparam int unsigned EmitDepth = 64;
  localparam int unsigned BeatsW = 36;
  localparam int unsigned PassW = AxiAddrW + BlkIdxW + 8;
  localparam int unsigned PassPadW = 128 - PassW;
  localparam int unsigned NumSources = 3;
  localparam int unsigned SrcRowptr = 0;
  localparam int unsigned SrcColidx = 1;
  localparam int unsigned SrcValue = 2;

  // padded to 128 bits so that the pass queue tiles onto 64x64 register files
  typedef struct packed {
    logic [PassPadW-1:0] pad;
    axi_addr_t           idx_addr;
    logic [BlkIdxW-1:0]  count;
    logic [3:0]          lane;
    logic [1:0]          slot;
    logic [1:0]          r;
  } emit_pass_t;

  logic                                      start;
  logic                                      mine_q;
  logic                                      active_q;
  logic                                      finish_q;
  logic                                      halted_q;

  // row pointer reader
  logic                                      rowptr_busy;
  logic                                      rowptr_err_valid;
  irz_err_t                                  rowptr_err;
  logic                                      rowptr_rd_valid;
  logic                                      rowptr_rd_ready;
  irz_rd_req_t                               rowptr_rd;
  logic                                      rowptr_rsp_valid;
  logic                                      rowptr_rsp_ready;
  logic                                      row_valid;
  logic                                      row_ready;
  irz_spmv_row_t                             row;

  // passes and requests
  logic                                      pass_busy;
  logic                                      idx_pass_valid;
  logic                                      idx_pass_ready;
  axi_addr_t                                 idx_pass_addr;
  logic          [               BeatsW-1:0] idx_pass_beats;
  logic                                      val_pass_valid;
  logic                                      val_pass_ready;
  axi_addr_t                                 val_pass_addr;
  logic          [               BeatsW-1:0] val_pass_beats;
  logic                                      val_pass_stride;
  logic                                      emit_pass_valid;
  logic                                      emit_pass_ready;
  emit_pass_t                                emit_pass;
  logic                                      idx_rd_valid;
  logic                                      idx_rd_ready;
  irz_rd_req_t                               idx_rd;
  logic                                      idx_req_busy;
  logic                                      val_rd_valid;
  logic                                      val_rd_ready;
  irz_rd_req_t                               val_rd;
  logic                                      val_req_busy;

  // read channels
  logic          [                      1:0] rd_valid_q;
  irz_rd_req_t                               rd_q             [         2];
  logic          [                      1:0] rd_load;
  logic                                      order_in_ready;
  logic                                      order_valid;
  logic                                      order_index;
  logic                                      order_pop;
  /* verilator lint_off UNUSEDSIGNAL */
  logic          [ $clog2(OrderDepth+1)-1:0] order_count;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                                      idx_rsp_valid;

  // beat buffers
  logic                                      idx_buf_in_ready;
  logic                                      idx_buf_valid;
  logic                                      idx_buf_pop;
  axi_data_t                                 idx_buf_data;
  /* verilator lint_off UNUSEDSIGNAL */
  logic          [$clog2(IdxBufBeats+1)-1:0] idx_buf_count;
  logic          [$clog2(ValBufBeats+1)-1:0] val_buf_count;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                                      val_buf_in_ready;
  logic                                      val_buf_valid;
  logic                                      val_buf_pop;
  axi_data_t                                 val_buf_data;

  // emitter and packers
  logic                                      emit_err_valid;
  irz_err_t                                  emit_err;
  logic                                      emit_done;
  logic          [                     63:0] emit_count;
  logic                                      emit_overflow;
  logic                                      rp_valid;
  logic                                      rp_ready;
  axi_addr_t                                 rp_addr;
  logic          [                     63:0] rp_data;
  logic                                      ix_valid;
  logic                                      ix_ready;
  axi_addr_t                                 ix_addr;
  logic          [                      4:0] ix_bytes;
  logic          [                    127:0] ix_data;
  logic                                      vl_valid;
  logic                                      vl_ready;
  axi_addr_t                                 vl_addr;
  logic          [                      5:0] vl_bytes;
  logic          [                    255:0] vl_data;
  logic          [           NumSources-1:0] pack_valid;
  logic          [           NumSources-1:0] pack_ready;
  irz_wr_beat_t                              pack_beat        [NumSources];
  logic          [           NumSources-1:0] pack_drained;

  // write channels
  logic          [                      1:0] wr_valid_q;
  irz_wr_beat_t                              wr_q             [         2];
  logic          [                      1:0] wr_load;
  logic          [           NumSources-1:0] grant            [         2];

  assign start = cmd_start_i && (irz_opcode_e'(cmd_i.desc.opcode) == OpConvert) &&
      cmd_i.desc.flags[FlagToCsrBit];

  // command state
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      mine_q   <= 1'b0;
      active_q <= 1'b0;
      finish_q <= 1'b0;
      halted_q <= 1'b0;
    end else if (kill_i) begin
      active_q <= 1'b0;
      finish_q <= 1'b0;
      halted_q <= 1'b0;
    end else if (cmd_start_i) begin
      mine_q   <= start;
      active_q <= start;
      finish_q <= 1'b0;
      halted_q <= 1'b0;
    end else begin
      // the read engine reports a read error, so the unit only stops and waits for the kill
      if ((idx_rsp_valid && rd_rsp_i[0].err) || (rd_rsp_valid_i[1] && rd_rsp_i[1].err) ||
          err_valid_o) begin
        halted_q <= 1'b1;
      end
      if (emit_done) begin
        finish_q <= 1'b1;
      end
      if (finish_q && (&pack_drained) && (wr_valid_q == '0) && !rowptr_busy && !pass_busy &&
          !idx_req_busy && !val_req_busy) begin
        active_q <= 1'b0;
        finish_q <= 1'b0;
      end
    end
  end

  irz_meta_rowptr u_rowptr (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .start_i       (start),
      .cmd_i         (cmd_i),
      .kill_i        (kill_i),
      .busy_o        (rowptr_busy),
      .err_valid_o   (rowptr_err_valid),
      .err_o         (rowptr_err),
      .rd_req_valid_o(rowptr_rd_valid),
      .rd_req_ready_i(rowptr_rd_ready),
      .rd_req_o      (rowptr_rd),
      .rd_rsp_valid_i(rowptr_rsp_valid),
      .rd_rsp_ready_o(rowptr_rsp_ready),
      .rd_rsp_i      (rd_rsp_i[0]),
      .row_valid_o   (row_valid),
      .row_ready_i   (row_ready),
      .row_o         (row)
  );

  irz_convert_csr_pass #(
      .BeatsW     (BeatsW),
      .EmitDepth  (EmitDepth),
      .emit_pass_t(emit_pass_t)
  ) u_pass (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .clear_i     (kill_i || start),
      .cmd_i       (cmd_i),
      .row_valid_i (row_valid),
      .row_ready_o (row_ready),
      .row_i       (row),
      .idx_valid_o (idx_pass_valid),
      .idx_ready_i (idx_pass_ready),
      .idx_addr_o  (idx_pass_addr),
      .idx_beats_o (idx_pass_beats),
      .val_valid_o (val_pass_valid),
      .val_ready_i (val_pass_ready),
      .val_addr_o  (val_pass_addr),
      .val_beats_o (val_pass_beats),
      .val_stride_o(val_pass_stride),
      .emit_valid_o(emit_pass_valid),
      .emit_ready_i(emit_pass_ready),
      .emit_o      (emit_pass),
      .busy_o      (pass_busy)
  );

  irz_convert_csr_req #(
      .BufBeats(IdxBufBeats),
      .BeatsW  (BeatsW)
  ) u_idx_req (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .clear_i      (kill_i || start),
      .halt_i       (halted_q),
      .pass_valid_i (idx_pass_valid),
      .pass_ready_o (idx_pass_ready),
      .pass_addr_i  (idx_pass_addr),
      .pass_beats_i (idx_pass_beats),
      .pass_stride_i(1'b0),
      .req_valid_o  (idx_rd_valid),
      .req_ready_i  (idx_rd_ready),
      .req_o        (idx_rd),
      .pop_i        (idx_buf_pop),
      .busy_o       (idx_req_busy)
  );

  irz_convert_csr_req #(
      .BufBeats(ValBufBeats),
      .BeatsW  (BeatsW)
  ) u_val_req (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .clear_i      (kill_i || start),
      .halt_i       (halted_q),
      .pass_valid_i (val_pass_valid),
      .pass_ready_o (val_pass_ready),
      .pass_addr_i  (val_pass_addr),
      .pass_beats_i (val_pass_beats),
      .pass_stride_i(val_pass_stride),
      .req_valid_o  (val_rd_valid),
      .req_ready_i  (val_rd_ready),
      .req_o        (val_rd),
      .pop_i        (val_buf_pop),
      .busy_o       (val_req_busy)
  );

  // RdConvert0 carries row pointers ahead of indices, RdConvert1 values
  assign rd_load[0] = (!rd_valid_q[0] || rd_req_ready_i[0]) && order_in_ready && !kill_i;
  assign rd_load[1] = (!rd_valid_q[1] || rd_req_ready_i[1]) && !kill_i;
  assign rowptr_rd_ready = rd_load[0];
  assign idx_rd_ready = rd_load[0] && !rowptr_rd_valid;
  assign val_rd_ready = rd_load[1];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rd_valid_q <= '0;
    end else if (kill_i || start) begin
      rd_valid_q <= '0;
    end else begin
      if (rd_load[0]) begin
        rd_valid_q[0] <= rowptr_rd_valid || idx_rd_valid;
      end else if (rd_req_ready_i[0]) begin
        rd_valid_q[0] <= 1'b0;
      end
      if (rd_load[1]) begin
        rd_valid_q[1] <= val_rd_valid;
      end else if (rd_req_ready_i[1]) begin
        rd_valid_q[1] <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (rd_load[0]) begin
      rd_q[0] <= rowptr_rd_valid ? rowptr_rd : idx_rd;
    end
    if (rd_load[1]) begin
      rd_q[1] <= val_rd;
    end
  end

  assign rd_req_valid_o = rd_valid_q & {2{!kill_i}};
  assign rd_req_o = rd_q;

  // source of each RdConvert0 burst in request order
  irz_fifo #(
      .T    (logic),
      .Depth(OrderDepth)
  ) u_order (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (kill_i || start),
      .in_valid_i (rd_load[0] && (rowptr_rd_valid || idx_rd_valid)),
      .in_ready_o (order_in_ready),
      .in_data_i  (!rowptr_rd_valid),
      .out_valid_o(order_valid),
      .out_ready_i(order_pop),
      .out_data_o (order_index),
      .count_o    (order_count)
  );

  assign rowptr_rsp_valid = rd_rsp_valid_i[0] && order_valid && !order_index && !kill_i;
  assign idx_rsp_valid = rd_rsp_valid_i[0] && order_valid && order_index && !kill_i;
  assign rd_rsp_ready_o[0] = kill_i ||
      (order_valid && (order_index ? idx_buf_in_ready : rowptr_rsp_ready));
  assign order_pop = rd_rsp_valid_i[0] && rd_rsp_ready_o[0] && rd_rsp_i[0].last && !kill_i;
  assign rd_rsp_ready_o[1] = (active_q && val_buf_in_ready) || kill_i;

  // response buffers, sized by the requesters' credits
  irz_fifo_ram #(
      .T    (axi_data_t),
      .Depth(IdxBufBeats)
  ) u_idx_buf (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (kill_i || start),
      .in_valid_i (idx_rsp_valid),
      .in_ready_o (idx_buf_in_ready),
      .in_data_i  (rd_rsp_i[0].data),
      .out_valid_o(idx_buf_valid),
      .out_ready_i(idx_buf_pop),
      .out_data_o (idx_buf_data),
      .count_o    (idx_buf_count)
  );

  irz_fifo_ram #(
      .T    (axi_data_t),
      .Depth(ValBufBeats)
  ) u_val_buf (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (kill_i || start),
      .in_valid_i (rd_rsp_valid_i[1] && !kill_i),
      .in_ready_o (val_buf_in_ready),
      .in_data_i  (rd_rsp_i[1].data),
      .out_valid_o(val_buf_valid),
      .out_ready_i(val_buf_pop),
      .out_data_o (val_buf_data),
      .count_o    (val_buf_count)
  );

  irz_convert_csr_emit #(
      .emit_pass_t(emit_pass_t)
  ) u_emit (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .start_i       (start),
      .cmd_i         (cmd_i),
      .kill_i        (kill_i),
      .halt_i        (halted_q),
      .pass_valid_i  (emit_pass_valid),
      .pass_ready_o  (emit_pass_ready),
      .pass_i        (emit_pass),
      .idx_valid_i   (idx_buf_valid),
      .idx_pop_o     (idx_buf_pop),
      .idx_i         (idx_buf_data),
      .val_valid_i   (val_buf_valid),
      .val_pop_o     (val_buf_pop),
      .val_i         (val_buf_data),
      .err_valid_o   (emit_err_valid),
      .err_o         (emit_err),
      .rowptr_valid_o(rp_valid),
      .rowptr_ready_i(rp_ready),
      .rowptr_addr_o (rp_addr),
      .rowptr_data_o (rp_data),
      .colidx_valid_o(ix_valid),
      .colidx_ready_i(ix_ready),
      .colidx_addr_o (ix_addr),
      .colidx_bytes_o(ix_bytes),
      .colidx_data_o (ix_data),
      .value_valid_o (vl_valid),
      .value_ready_i (vl_ready),
      .value_addr_o  (vl_addr),
      .value_bytes_o (vl_bytes),
      .value_data_o  (vl_data),
      .done_o        (emit_done),
      .count_o       (emit_count),
      .overflow_o    (emit_overflow)
  );

  irz_convert_csr_pack #(
      .InBytes(8),
      .Region (RegionOut0)
  ) u_rowptr_pack (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .clear_i     (kill_i || start),
      .in_valid_i  (rp_valid),
      .in_ready_o  (rp_ready),
      .in_addr_i   (rp_addr),
      .in_bytes_i  (4'd8),
      .in_data_i   (rp_data),
      .drain_i     (finish_q),
      .drained_o   (pack_drained[SrcRowptr]),
      .beat_valid_o(pack_valid[SrcRowptr]),
      .beat_ready_i(pack_ready[SrcRowptr]),
      .beat_o      (pack_beat[SrcRowptr])
  );

  irz_convert_csr_pack #(
      .InBytes(16),
      .Region (RegionOut1)
  ) u_colidx_pack (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .clear_i     (kill_i || start),
      .in_valid_i  (ix_valid),
      .in_ready_o  (ix_ready),
      .in_addr_i   (ix_addr),
      .in_bytes_i  (ix_bytes),
      .in_data_i   (ix_data),
      .drain_i     (finish_q),
      .drained_o   (pack_drained[SrcColidx]),
      .beat_valid_o(pack_valid[SrcColidx]),
      .beat_ready_i(pack_ready[SrcColidx]),
      .beat_o      (pack_beat[SrcColidx])
  );

  irz_convert_csr_pack #(
      .InBytes(32),
      .Region (RegionOut2)
  ) u_value_pack (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .clear_i     (kill_i || start),
      .in_valid_i  (vl_valid),
      .in_ready_o  (vl_ready),
      .in_addr_i   (vl_addr),
      .in_bytes_i  (vl_bytes),
      .in_data_i   (vl_data),
      .drain_i     (finish_q),
      .drained_o   (pack_drained[SrcValue]),
      .beat_valid_o(pack_valid[SrcValue]),
      .beat_ready_i(pack_ready[SrcValue]),
      .beat_o      (pack_beat[SrcValue])
  );

  // write port by address bit 8, row pointers first and values last
  always_comb begin
    for (int unsigned p = 0; p < 2; p++) begin
      logic taken;
      taken = 1'b0;
      grant[p] = '0;
      for (int unsigned s = 0; s < NumSources; s++) begin
        if (pack_valid[s] && (pack_beat[s].addr[8] == p[0]) && !taken) begin
          grant[p][s] = 1'b1;
          taken = 1'b1;
        end
      end
      wr_load[p] = (!wr_valid_q[p] || wr_ready_i[p]) && !kill_i;
    end
    for (int unsigned s = 0; s < NumSources; s++) begin
      pack_ready[s] = (grant[0][s] && wr_load[0]) || (grant[1][s] && wr_load[1]);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wr_valid_q <= '0;
    end else if (kill_i || start) begin
      wr_valid_q <= '0;
    end else begin
      for (int unsigned p = 0; p < 2; p++) begin
        if (wr_load[p]) begin
          wr_valid_q[p] <= (grant[p] != '0);
        end else if (wr_ready_i[p]) begin
          wr_valid_q[p] <= 1'b0;
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    for (int unsigned p = 0; p < 2; p++) begin
      if (wr_load[p]) begin
        for (int unsigned s = 0; s < NumSources; s++) begin
          if (grant[p][s]) begin
            wr_q[p] <= pack_beat[s];
          end
        end
      end
    end
  end

  assign wr_valid_o = wr_valid_q & {2{!kill_i}};
  assign wr_o = wr_q;

  assign err_valid_o = rowptr_err_valid || emit_err_valid;
  assign err_o = rowptr_err_valid ? rowptr_err : emit_err;
  assign idle_o = !active_q;
  assign count_o = emit_count;
  assign cap_overflow_o = mine_q && emit_overflow;

`ifndef SYNTHESIS
  // offered requests and beats stay until taken
  for (genvar p = 0; p < 2; p++) begin : gen_hold_checks
    logic         rd_wait_q;
    logic         wr_wait_q;
    irz_rd_req_t  rd_prev_q;
    irz_wr_beat_t wr_prev_q;

    always_ff @(posedge clk_i) begin
      rd_wait_q <= rd_req_valid_o[p] && !rd_req_ready_i[p] && !kill_i;
      wr_wait_q <= wr_valid_o[p] && !wr_ready_i[p] && !kill_i;
      rd_prev_q <= rd_req_o[p];
      wr_prev_q <= wr_o[p];
    end

    rd_hold_a :
    assert property (@(posedge clk_i) disable iff (!rst_ni || kill_i)
        rd_wait_q |-> rd_req_valid_o[p] && (rd_req_o[p] == rd_prev_q));
    wr_hold_a :
    assert property (@(posedge clk_i) disable iff (!rst_ni || kill_i)
        wr_wait_q |-> wr_valid_o[p] && (wr_o[p] == wr_prev_q));
  end

  wr_port_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      (wr_valid_o[0] |-> !wr_o[0].addr[8]) and (wr_valid_o[1] |-> wr_o[1].addr[8]));
  rsp_has_order_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni || kill_i)
      rd_rsp_valid_i[0] |-> order_valid && rd_rsp_ready_o[0]);
  rsp_has_room_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni || kill_i)
      rd_rsp_valid_i[1] |-> rd_rsp_ready_o[1]);
  one_grant_per_source_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (grant[0] & grant[1]) == '0);
  idle_without_traffic_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      idle_o |-> (rd_req_valid_o == '0) && (wr_valid_o == '0) && !err_valid_o);
  busy_after_start_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni || kill_i) start |=> !idle_o);
`endif

endmodule
