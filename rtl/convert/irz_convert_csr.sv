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
  localparam int unsigned NumSources = 3;
  localparam int unsigned SrcRowptr = 0;
  localparam int unsigned SrcColidx = 1;
  localparam int unsigned SrcValue = 2;
  // the three packers are one block in layout, so all take the widest entry and zero-extend theirs
  localparam int unsigned PackBytes = 32;
  localparam int unsigned PackW = 8 * PackBytes;
  localparam int unsigned PackCountW = $clog2(PackBytes + 1);

  logic                                     start;
  logic                                     mine_q;
  logic                                     active_q;
  logic                                     finish_q;
  logic                                     halted_q;

  // row pointer reader
  logic                                     rowptr_busy;
  logic                                     rowptr_err_valid;
  irz_err_t                                 rowptr_err;
  logic                                     rowptr_rd_valid;
  logic                                     rowptr_rd_ready;
  irz_rd_req_t                              rowptr_rd;
  logic                                     rowptr_rsp_valid;
  logic                                     rowptr_rsp_ready;
  logic                                     row_valid;
  logic                                     row_ready;
  irz_spmv_row_t                            row;

  // passes, requests, buffers and emitter
  logic                                     core_busy;
  logic                                     idx_rd_valid;
  logic                                     idx_rd_ready;
  irz_rd_req_t                              idx_rd;
  logic                                     val_rd_valid;
  logic                                     val_rd_ready;
  irz_rd_req_t                              val_rd;

  // read channels
  logic          [                     1:0] rd_valid_q;
  irz_rd_req_t                              rd_q             [         2];
  logic          [                     1:0] rd_load;
  logic                                     order_in_ready;
  logic                                     order_valid;
  logic                                     order_index;
  logic                                     order_pop;
  /* verilator lint_off UNUSEDSIGNAL */
  logic          [$clog2(OrderDepth+1)-1:0] order_count;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                                     idx_rsp_valid;

  // beat buffers
  logic                                     idx_buf_in_ready;
  logic                                     val_buf_in_ready;

  // emitter and packers
  logic                                     emit_err_valid;
  irz_err_t                                 emit_err;
  logic                                     emit_done;
  logic          [                    63:0] emit_count;
  logic                                     emit_overflow;
  logic                                     rp_valid;
  logic                                     rp_ready;
  axi_addr_t                                rp_addr;
  logic          [                    63:0] rp_data;
  logic                                     ix_valid;
  logic                                     ix_ready;
  axi_addr_t                                ix_addr;
  logic          [                     4:0] ix_bytes;
  logic          [                   127:0] ix_data;
  logic                                     vl_valid;
  logic                                     vl_ready;
  axi_addr_t                                vl_addr;
  logic          [                     5:0] vl_bytes;
  logic          [                   255:0] vl_data;
  logic          [          NumSources-1:0] pack_valid;
  logic          [          NumSources-1:0] pack_ready;
  irz_wr_beat_t                             pack_beat        [NumSources];
  logic          [          NumSources-1:0] pack_drained;

  // write channels
  logic          [                     1:0] wr_valid_q;
  irz_wr_beat_t                             wr_q             [         2];
  logic          [                     1:0] wr_load;
  logic          [          NumSources-1:0] grant            [         2];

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
      if (finish_q && (&pack_drained) && (wr_valid_q == '0) && !rowptr_busy && !core_busy) begin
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

  irz_convert_csr_core #(
      .IdxBufBeats(IdxBufBeats),
      .ValBufBeats(ValBufBeats)
  ) u_core (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .start_i         (start),
      .cmd_i           (cmd_i),
      .kill_i          (kill_i),
      .halt_i          (halted_q),
      .busy_o          (core_busy),
      .row_valid_i     (row_valid),
      .row_ready_o     (row_ready),
      .row_i           (row),
      .idx_rd_valid_o  (idx_rd_valid),
      .idx_rd_ready_i  (idx_rd_ready),
      .idx_rd_o        (idx_rd),
      .val_rd_valid_o  (val_rd_valid),
      .val_rd_ready_i  (val_rd_ready),
      .val_rd_o        (val_rd),
      .idx_beat_valid_i(idx_rsp_valid),
      .idx_beat_ready_o(idx_buf_in_ready),
      .idx_beat_i      (rd_rsp_i[0].data),
      .val_beat_valid_i(rd_rsp_valid_i[1] && !kill_i),
      .val_beat_ready_o(val_buf_in_ready),
      .val_beat_i      (rd_rsp_i[1].data),
      .err_valid_o     (emit_err_valid),
      .err_o           (emit_err),
      .rowptr_valid_o  (rp_valid),
      .rowptr_ready_i  (rp_ready),
      .rowptr_addr_o   (rp_addr),
      .rowptr_data_o   (rp_data),
      .colidx_valid_o  (ix_valid),
      .colidx_ready_i  (ix_ready),
      .colidx_addr_o   (ix_addr),
      .colidx_bytes_o  (ix_bytes),
      .colidx_data_o   (ix_data),
      .value_valid_o   (vl_valid),
      .value_ready_i   (vl_ready),
      .value_addr_o    (vl_addr),
      .value_bytes_o   (vl_bytes),
      .value_data_o    (vl_data),
      .done_o          (emit_done),
      .count_o         (emit_count),
      .overflow_o      (emit_overflow)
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

  irz_convert_csr_pack u_rowptr_pack (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .clear_i     (kill_i || start),
      .region_i    (RegionOut0),
      .in_valid_i  (rp_valid),
      .in_ready_o  (rp_ready),
      .in_addr_i   (rp_addr),
      .in_bytes_i  (PackCountW'(8)),
      .in_data_i   (PackW'(rp_data)),
      .drain_i     (finish_q),
      .drained_o   (pack_drained[SrcRowptr]),
      .beat_valid_o(pack_valid[SrcRowptr]),
      .beat_ready_i(pack_ready[SrcRowptr]),
      .beat_o      (pack_beat[SrcRowptr])
  );

  irz_convert_csr_pack u_colidx_pack (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .clear_i     (kill_i || start),
      .region_i    (RegionOut1),
      .in_valid_i  (ix_valid),
      .in_ready_o  (ix_ready),
      .in_addr_i   (ix_addr),
      .in_bytes_i  (PackCountW'(ix_bytes)),
      .in_data_i   (PackW'(ix_data)),
      .drain_i     (finish_q),
      .drained_o   (pack_drained[SrcColidx]),
      .beat_valid_o(pack_valid[SrcColidx]),
      .beat_ready_i(pack_ready[SrcColidx]),
      .beat_o      (pack_beat[SrcColidx])
  );

  irz_convert_csr_pack u_value_pack (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .clear_i     (kill_i || start),
      .region_i    (RegionOut2),
      .in_valid_i  (vl_valid),
      .in_ready_o  (vl_ready),
      .in_addr_i   (vl_addr),
      .in_bytes_i  (PackCountW'(vl_bytes)),
      .in_data_i   (PackW'(vl_data)),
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
