// the converter has no sized structure taken from Cfg, and it takes Cfg like every unit
/* verilator lint_off UNUSEDPARAM */
module irz_convert_bcsr #(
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
    // RdConvert0, RdConvert1
    output logic                  [ 1:0] rd_req_valid_o,
    input  logic                  [ 1:0] rd_req_ready_i,
    output irz_pkg::irz_rd_req_t         rd_req_o      [2],
    input  logic                  [ 1:0] rd_rsp_valid_i,
    output logic                  [ 1:0] rd_rsp_ready_o,
    input  irz_pkg::irz_rd_rsp_t         rd_rsp_i      [2],
    // WrConvert0, WrConvert1
    output logic                  [ 1:0] wr_valid_o,
    input  logic                  [ 1:0] wr_ready_i,
    output irz_pkg::irz_wr_beat_t        wr_o          [2],
    output logic                  [63:0] count_o,
    output logic                         cap_overflow_o
);

  import irz_pkg::*;
  import irz_convert_bcsr_pkg::*;

  localparam int unsigned Lanes = LaneCount;
  localparam int unsigned EntryW = SourceEntryW;
  localparam int unsigned LaneBufBeats = 64;
  // index credits stay below the buffer depth, so fewer entries wait behind the last read and
  // the tail after it stays inside the completion bound
  localparam int unsigned IdxCreditBeats = 32;
  localparam int unsigned IdxSources = Lanes + 1;
  localparam int unsigned RowptrSource = Lanes;
  localparam int unsigned RecQueueDepth = 2;
  localparam int unsigned WritePorts = 2;
  localparam int unsigned PortBit = 8;

  logic                                       active_q;
  logic                                       halted_q;
  logic                                       err_valid_q;
  irz_err_t                                   err_q;
  logic         [                        1:0] value_shift_q;

  logic                                       clear;
  logic                                       halt;

  // row pointers
  logic                                       rp_err_valid;
  axi_addr_t                                  rp_err_addr;
  logic                                       rp_req_valid;
  irz_rd_req_t                                rp_req;
  logic                                       rp_row_valid;
  logic         [                        1:0] rp_row_lane;
  logic         [                 EntryW-1:0] rp_row_first;
  logic         [                 EntryW-1:0] rp_row_end;
  logic                                       rp_busy;

  // lanes
  logic         [                  Lanes-1:0] lane_row_ready;
  logic         [                  Lanes-1:0] lane_err_valid;
  axi_addr_t                                  lane_err_addr  [     Lanes];
  logic         [                  Lanes-1:0] lane_busy;
  logic         [                  Lanes-1:0] entry_valid;
  lane_entry_t                                entry          [     Lanes];
  logic         [                  Lanes-1:0] entry_pop;

  // read channels
  logic         [             IdxSources-1:0] idx_req_valid;
  irz_rd_req_t                                idx_req        [IdxSources];
  logic         [             IdxSources-1:0] idx_grant;
  logic         [             IdxSources-1:0] idx_beat_valid;
  axi_data_t                                  idx_beat;
  logic                                       idx_rsp_err;
  logic                                       idx_ch_busy;
  logic         [                  Lanes-1:0] val_req_valid;
  irz_rd_req_t                                val_req        [     Lanes];
  logic         [                  Lanes-1:0] val_grant;
  logic         [                  Lanes-1:0] val_beat_valid;
  axi_data_t                                  val_beat;
  logic                                       val_rsp_err;
  logic                                       val_ch_busy;

  // merge and write
  logic                                       rec_valid;
  logic                                       rec_ready;
  logic                                       blk_valid;
  logic                                       blk_ready;
  block_rec_t                                 blk;
  logic         [$clog2(RecQueueDepth+1)-1:0] rec_count;
  block_rec_t                                 rec;
  logic                                       merge_busy;
  logic                                       write_done;

  // write ports
  logic         [                        1:0] src_valid;
  logic         [                        1:0] src_ready;
  irz_wr_beat_t                               src_beat       [         2];
  logic         [                        3:0] value_push;
  irz_wr_beat_t                               value_beat     [         4];
  logic         [                        3:0] value_ready;
  logic         [                        3:0] value_empty;
  logic         [             WritePorts-1:0] port_idle;
  logic         [                        1:0] port_src_valid [WritePorts];
  logic         [                        1:0] port_src_take  [WritePorts];

  logic                                       err_any;
  irz_err_t                                   err_pick;

  assign clear = cmd_start_i || kill_i;
  assign halt  = halted_q;

  always_ff @(posedge clk_i) begin
    if (cmd_start_i) begin
      value_shift_q <= 2'd3 - 2'(cmd_i.desc.dtype);
    end
  end

  irz_convert_bcsr_rowptr #(
      .EntryW(EntryW)
  ) u_rowptr (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .start_i     (cmd_start_i),
      .clear_i     (clear),
      .halt_i      (halt),
      .cmd_i       (cmd_i),
      .err_valid_o (rp_err_valid),
      .err_addr_o  (rp_err_addr),
      .req_valid_o (rp_req_valid),
      .req_o       (rp_req),
      .req_grant_i (idx_grant[RowptrSource]),
      .beat_valid_i(idx_beat_valid[RowptrSource]),
      .beat_i      (idx_beat),
      .row_valid_o (rp_row_valid),
      .row_lane_o  (rp_row_lane),
      .row_first_o (rp_row_first),
      .row_end_o   (rp_row_end),
      .row_ready_i (lane_row_ready[rp_row_lane]),
      .busy_o      (rp_busy)
  );

  assign idx_req_valid[RowptrSource] = rp_req_valid;
  assign idx_req[RowptrSource] = rp_req;

  for (genvar r = 0; r < Lanes; r++) begin : gen_lane
    irz_convert_bcsr_lane #(
        .EntryW        (EntryW),
        .BufBeats      (LaneBufBeats),
        .IdxCreditBeats(IdxCreditBeats)
    ) u_lane (
        .clk_i           (clk_i),
        .rst_ni          (rst_ni),
        .clear_i         (clear),
        .halt_i          (halt),
        .colidx_base_i   (cmd_i.desc.a_colidx),
        .value_base_i    (cmd_i.desc.a_values),
        .value_shift_i   (value_shift_q),
        .cols_i          (cmd_i.desc.k),
        .row_valid_i     (rp_row_valid && (rp_row_lane == 2'(r))),
        .row_ready_o     (lane_row_ready[r]),
        .row_first_i     (rp_row_first),
        .row_end_i       (rp_row_end),
        .idx_req_valid_o (idx_req_valid[r]),
        .idx_req_o       (idx_req[r]),
        .idx_req_grant_i (idx_grant[r]),
        .idx_beat_valid_i(idx_beat_valid[r]),
        .idx_beat_i      (idx_beat),
        .val_req_valid_o (val_req_valid[r]),
        .val_req_o       (val_req[r]),
        .val_req_grant_i (val_grant[r]),
        .val_beat_valid_i(val_beat_valid[r]),
        .val_beat_i      (val_beat),
        .entry_valid_o   (entry_valid[r]),
        .entry_o         (entry[r]),
        .entry_pop_i     (entry_pop[r]),
        .err_valid_o     (lane_err_valid[r]),
        .err_addr_o      (lane_err_addr[r]),
        .busy_o          (lane_busy[r])
    );
  end

  // RdConvert0 carries row pointers and indices, RdConvert1 values
  irz_convert_bcsr_rdch #(
      .Sources(IdxSources)
  ) u_idx_ch (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .clear_i       (clear),
      .halt_i        (halt),
      .req_valid_i   (idx_req_valid),
      .req_i         (idx_req),
      .req_grant_o   (idx_grant),
      .rd_req_valid_o(rd_req_valid_o[0]),
      .rd_req_ready_i(rd_req_ready_i[0]),
      .rd_req_o      (rd_req_o[0]),
      .rd_rsp_valid_i(rd_rsp_valid_i[0]),
      .rd_rsp_ready_o(rd_rsp_ready_o[0]),
      .rd_rsp_i      (rd_rsp_i[0]),
      .beat_valid_o  (idx_beat_valid),
      .beat_o        (idx_beat),
      .rsp_err_o     (idx_rsp_err),
      .busy_o        (idx_ch_busy)
  );

  irz_convert_bcsr_rdch #(
      .Sources(Lanes)
  ) u_val_ch (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .clear_i       (clear),
      .halt_i        (halt),
      .req_valid_i   (val_req_valid),
      .req_i         (val_req),
      .req_grant_o   (val_grant),
      .rd_req_valid_o(rd_req_valid_o[1]),
      .rd_req_ready_i(rd_req_ready_i[1]),
      .rd_req_o      (rd_req_o[1]),
      .rd_rsp_valid_i(rd_rsp_valid_i[1]),
      .rd_rsp_ready_o(rd_rsp_ready_o[1]),
      .rd_rsp_i      (rd_rsp_i[1]),
      .beat_valid_o  (val_beat_valid),
      .beat_o        (val_beat),
      .rsp_err_o     (val_rsp_err),
      .busy_o        (val_ch_busy)
  );

  irz_convert_bcsr_merge u_merge (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .clear_i      (clear),
      .halt_i       (halt),
      .entry_valid_i(entry_valid),
      .entry_i      (entry),
      .entry_pop_o  (entry_pop),
      .rec_valid_o  (rec_valid),
      .rec_ready_i  (rec_ready),
      .rec_o        (rec),
      .busy_o       (merge_busy)
  );

  // a queue between the merge and the writer keeps the packer checks off the merge step
  irz_fifo #(
      .T    (block_rec_t),
      .Depth(RecQueueDepth)
  ) u_rec_queue (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (clear),
      .in_valid_i (rec_valid),
      .in_ready_o (rec_ready),
      .in_data_i  (rec),
      .out_valid_o(blk_valid),
      .out_ready_i(blk_ready),
      .out_data_o (blk),
      .count_o    (rec_count)
  );

  irz_convert_bcsr_write u_write (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .start_i       (cmd_start_i),
      .clear_i       (kill_i),
      .halt_i        (halt),
      .cmd_i         (cmd_i),
      .rec_valid_i   (blk_valid),
      .rec_ready_o   (blk_ready),
      .rec_i         (blk),
      .src_valid_o   (src_valid),
      .src_ready_i   (src_ready),
      .src_beat_o    (src_beat),
      .value_push_o  (value_push),
      .value_beat_o  (value_beat),
      .value_ready_i (value_ready),
      .value_empty_i (value_empty),
      .port_idle_i   (port_idle),
      .done_o        (write_done),
      .count_o       (count_o),
      .cap_overflow_o(cap_overflow_o)
  );

  // write ports, each with its own value queues
  for (genvar p = 0; p < WritePorts; p++) begin : gen_wport
    for (genvar s = 0; s < 2; s++) begin : gen_src
      assign port_src_valid[p][s] = src_valid[s] && (src_beat[s].addr[PortBit] == 1'(p));
    end

    irz_convert_bcsr_wport u_wport (
        .clk_i        (clk_i),
        .rst_ni       (rst_ni),
        .clear_i      (kill_i),
        .halt_i       (halt),
        .src_valid_i  (port_src_valid[p]),
        .src_beat_i   (src_beat),
        .src_take_o   (port_src_take[p]),
        .value_push_i (value_push[2*p+:2]),
        .value_beat_i (value_beat[2*p:2*p+1]),
        .value_ready_o(value_ready[2*p+:2]),
        .value_empty_o(value_empty[2*p+:2]),
        .idle_o       (port_idle[p]),
        .wr_valid_o   (wr_valid_o[p]),
        .wr_ready_i   (wr_ready_i[p]),
        .wr_o         (wr_o[p])
    );
  end

  assign src_ready = port_src_take[0] | port_src_take[1];

  // first error wins, row pointers ahead of the lanes in a tie
  always_comb begin
    err_any  = rp_err_valid || (lane_err_valid != '0);
    err_pick = '{code: StatusBadRowptr, addr: rp_err_addr};
    if (!rp_err_valid) begin
      for (int r = Lanes - 1; r >= 0; r--) begin
        if (lane_err_valid[r]) begin
          err_pick = '{code: StatusBadColidx, addr: lane_err_addr[r]};
        end
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      active_q <= 1'b0;
      halted_q <= 1'b0;
      err_valid_q <= 1'b0;
      err_q <= '{code: StatusOk, addr: '0};
    end else if (kill_i) begin
      active_q <= 1'b0;
      halted_q <= 1'b0;
      err_valid_q <= 1'b0;
    end else if (cmd_start_i) begin
      active_q <= 1'b1;
      halted_q <= 1'b0;
      err_valid_q <= 1'b0;
    end else begin
      err_valid_q <= 1'b0;
      if (active_q && !halted_q && err_any) begin
        err_valid_q <= 1'b1;
        err_q <= err_pick;
      end
      // the read engine reports read errors itself, and the unit only stops
      if (active_q && (err_any || idx_rsp_err || val_rsp_err)) begin
        halted_q <= 1'b1;
      end
      if (write_done && !halted_q) begin
        active_q <= 1'b0;
      end
    end
  end

  assign idle_o = !active_q;
  assign err_valid_o = err_valid_q;
  assign err_o = err_q;

`ifndef SYNTHESIS
  // every stream is empty when a command completes without a kill
  drained_at_done_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni || kill_i)
      write_done && !halted_q |-> !rp_busy && (lane_busy == '0) && !merge_busy &&
      (rec_count == '0) &&
      !idx_ch_busy && !val_ch_busy);
  idle_after_start_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) cmd_start_i && !kill_i |=> !idle_o);
  for (genvar p = 0; p < WritePorts; p++) begin : gen_port_checks
    wr_port_a :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        wr_valid_o[p] |-> wr_o[p].addr[PortBit] == 1'(p) && wr_o[p].last && wr_o[p].len == '0);
  end
  err_once_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) err_valid_o |=> !err_valid_o);
`endif

endmodule
