module irz_convert_bcsr_write (
    input  logic                                    clk_i,
    input  logic                                    rst_ni,
    input  logic                                    start_i,
    input  logic                                    clear_i,
    input  logic                                    halt_i,
    // type, cap, mb and the destination bases are used here
    /* verilator lint_off UNUSEDSIGNAL */
    input  irz_pkg::irz_cmd_t                       cmd_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                                    rec_valid_i,
    output logic                                    rec_ready_o,
    input  irz_convert_bcsr_pkg::block_rec_t        rec_i,
    output logic                             [ 1:0] wr_valid_o,
    input  logic                             [ 1:0] wr_ready_i,
    output irz_pkg::irz_wr_beat_t                   wr_o          [2],
    output logic                                    done_o,
    output logic                             [63:0] count_o,
    output logic                                    cap_overflow_o
);

  import irz_pkg::*;
  import irz_convert_bcsr_pkg::*;

  localparam int unsigned PortBit = 8;
  localparam int unsigned Sources = 4;
  localparam int unsigned SrcRowptr = 0;
  localparam int unsigned SrcColidx = 1;
  localparam int unsigned SrcValueLow = 2;
  localparam int unsigned SrcValueHigh = 3;
  localparam int unsigned ValueQueues = 4;
  localparam int unsigned OutDepth = 2;
  localparam int unsigned RowCountW = BlkDimW + 1;

  logic                                  active_q;
  logic                                  init_q;
  logic                                  finish_q;
  logic         [                   1:0] shift_q;
  logic         [         RowCountW-1:0] rows_left_q;
  logic         [            CountW-1:0] count_q;
  logic         [            CountW-1:0] room_q;
  logic                                  overflow_q;
  axi_addr_t                             rowptr_addr_q;
  axi_addr_t                             colidx_addr_q;
  axi_addr_t                             value_addr_q;

  logic                                  keep;
  logic                                  need_value;
  logic                                  need_colidx;
  logic                                  can_take;
  logic                                  others_ready;
  logic                                  take;
  logic                                  rowptr_valid;
  logic                                  rowptr_ready;
  logic         [            CountW-1:0] count_next;
  logic                                  colidx_ready;
  logic                                  value_ready;
  logic                                  rowptr_drained;
  logic                                  colidx_drained;
  logic                                  value_drained;
  logic                                  src_valid        [          2];
  logic                                  src_ready        [          2];
  irz_wr_beat_t                          src_beat         [          2];
  logic         [       ValueQueues-1:0] value_beat_valid;
  logic         [       ValueQueues-1:0] value_beat_ready;
  irz_wr_beat_t                          value_beat       [ValueQueues];
  logic         [                   1:0] out_ready;
  logic         [$clog2(OutDepth+1)-1:0] out_count        [          2];
  logic         [                   1:0] port_idle;

  // one record per cycle
  assign keep = (room_q != '0);
  assign need_value = rec_i.block && keep;
  assign need_colidx = rec_i.block && keep;
  assign others_ready = active_q && !init_q && !finish_q && !halt_i &&
      (!need_colidx || colidx_ready) && (!rec_i.row_end || rowptr_ready);
  assign can_take = others_ready && (!need_value || value_ready);
  assign rec_ready_o = can_take;
  assign take = rec_valid_i && can_take;
  assign count_next = count_q + CountW'(rec_i.block);

  // row pointer entry 0 goes out first
  assign rowptr_valid = active_q && !halt_i && (init_q || (take && rec_i.row_end));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      active_q <= 1'b0;
      init_q <= 1'b0;
      finish_q <= 1'b0;
      count_q <= '0;
      overflow_q <= 1'b0;
      shift_q <= '0;
      rows_left_q <= '0;
      room_q <= '0;
    end else if (start_i) begin
      active_q <= 1'b1;
      init_q <= 1'b1;
      finish_q <= 1'b0;
      count_q <= '0;
      overflow_q <= 1'b0;
      shift_q <= 2'd3 - 2'(cmd_i.desc.dtype);
      rows_left_q <= RowCountW'(cmd_i.mb);
      room_q <= cmd_i.desc.cap;
    end else if (clear_i) begin
      active_q <= 1'b0;
      init_q   <= 1'b0;
      finish_q <= 1'b0;
    end else begin
      if (init_q && rowptr_ready && !halt_i) begin
        init_q <= 1'b0;
      end
      if (take) begin
        count_q <= count_next;
        if (rec_i.block && !keep) begin
          overflow_q <= 1'b1;
        end
        if (rec_i.row_end) begin
          rows_left_q <= rows_left_q - 1'b1;
        end
        if (rec_i.block && keep) begin
          room_q <= room_q - 1'b1;
        end
        if (rec_i.row_end && (rows_left_q == RowCountW'(1))) begin
          finish_q <= 1'b1;
        end
      end
      if (finish_q && rowptr_drained && colidx_drained && value_drained && (&port_idle)) begin
        active_q <= 1'b0;
        finish_q <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (start_i) begin
      rowptr_addr_q <= cmd_i.desc.c_rowptr;
      colidx_addr_q <= cmd_i.desc.c_colidx;
      value_addr_q  <= cmd_i.desc.c_values;
    end else begin
      if (init_q && rowptr_ready && !halt_i) begin
        rowptr_addr_q <= rowptr_addr_q + 64'd8;
      end
      if (take) begin
        if (rec_i.row_end) begin
          rowptr_addr_q <= rowptr_addr_q + 64'd8;
        end
        if (rec_i.block && keep) begin
          colidx_addr_q <= colidx_addr_q + 64'd4;
          value_addr_q  <= value_addr_q + (64'd16 << shift_q);
        end
      end
    end
  end

  // packers
  irz_out_pack #(
      .EntryBytes(8),
      .Region    (RegionOut0)
  ) u_rowptr (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .clear_i      (clear_i),
      .entry_valid_i(rowptr_valid),
      .entry_ready_o(rowptr_ready),
      .entry_addr_i (rowptr_addr_q),
      .entry_data_i (init_q ? 64'd0 : count_next),
      .drain_i      (finish_q),
      .drained_o    (rowptr_drained),
      .beat_valid_o (src_valid[SrcRowptr]),
      .beat_ready_i (src_ready[SrcRowptr]),
      .beat_o       (src_beat[SrcRowptr])
  );

  irz_out_pack #(
      .EntryBytes(4),
      .Region    (RegionOut1)
  ) u_colidx (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .clear_i      (clear_i),
      .entry_valid_i(take && need_colidx),
      .entry_ready_o(colidx_ready),
      .entry_addr_i (colidx_addr_q),
      .entry_data_i (32'(rec_i.bcol)),
      .drain_i      (finish_q),
      .drained_o    (colidx_drained),
      .beat_valid_o (src_valid[SrcColidx]),
      .beat_ready_i (src_ready[SrcColidx]),
      .beat_o       (src_beat[SrcColidx])
  );

  irz_convert_bcsr_vpack u_value (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .clear_i      (clear_i),
      .shift_i      (shift_q),
      .block_valid_i(rec_valid_i && others_ready && need_value),
      .block_ready_o(value_ready),
      .block_addr_i (value_addr_q),
      .block_data_i (rec_i.data),
      .drain_i      (finish_q),
      .drained_o    (value_drained),
      .beat_valid_o (value_beat_valid),
      .beat_ready_i (value_beat_ready),
      .beat_o       (value_beat)
  );

  // per write port: its two value queues and the row pointer and index beats for it
  logic [1:0][Sources-1:0] port_req;
  logic [1:0][Sources-1:0] port_grant;
  /* verilator lint_off UNUSEDSIGNAL */
  logic [1:0][$clog2(Sources)-1:0] port_grant_idx;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [1:0] port_push;
  irz_wr_beat_t port_beat[2];

  for (genvar p = 0; p < 2; p++) begin : gen_port
    assign port_req[p][SrcRowptr] = src_valid[SrcRowptr] &&
        (src_beat[SrcRowptr].addr[PortBit] == 1'(p));
    assign port_req[p][SrcColidx] = src_valid[SrcColidx] &&
        (src_beat[SrcColidx].addr[PortBit] == 1'(p));
    assign port_req[p][SrcValueLow] = value_beat_valid[2*p];
    assign port_req[p][SrcValueHigh] = value_beat_valid[2*p+1];
    assign port_push[p] = out_ready[p] && !halt_i && (port_req[p] != '0);

    irz_rr_arb #(
        .N(Sources)
    ) u_arb (
        .clk_i      (clk_i),
        .rst_ni     (rst_ni),
        .req_i      (port_req[p]),
        .grant_o    (port_grant[p]),
        .grant_idx_o(port_grant_idx[p]),
        .advance_i  (port_push[p])
    );

    always_comb begin
      port_beat[p] = value_beat[2*p];
      if (port_grant[p][SrcRowptr]) begin
        port_beat[p] = src_beat[SrcRowptr];
      end else if (port_grant[p][SrcColidx]) begin
        port_beat[p] = src_beat[SrcColidx];
      end else if (port_grant[p][SrcValueHigh]) begin
        port_beat[p] = value_beat[2*p+1];
      end
    end

    assign value_beat_ready[2*p]   = port_push[p] && port_grant[p][SrcValueLow];
    assign value_beat_ready[2*p+1] = port_push[p] && port_grant[p][SrcValueHigh];

    irz_fifo #(
        .T    (irz_wr_beat_t),
        .Depth(OutDepth)
    ) u_out (
        .clk_i      (clk_i),
        .rst_ni     (rst_ni),
        .flush_i    (clear_i),
        .in_valid_i (port_push[p]),
        .in_ready_o (out_ready[p]),
        .in_data_i  (port_beat[p]),
        .out_valid_o(wr_valid_o[p]),
        .out_ready_i(wr_ready_i[p]),
        .out_data_o (wr_o[p]),
        .count_o    (out_count[p])
    );

    assign port_idle[p] = (out_count[p] == '0) && (port_req[p] == '0);
  end

  assign src_ready[SrcRowptr] = (port_push[0] && port_grant[0][SrcRowptr]) ||
      (port_push[1] && port_grant[1][SrcRowptr]);
  assign src_ready[SrcColidx] = (port_push[0] && port_grant[0][SrcColidx]) ||
      (port_push[1] && port_grant[1][SrcColidx]);

  assign done_o = active_q && finish_q && rowptr_drained && colidx_drained && value_drained &&
      (&port_idle);
  assign count_o = count_q;
  assign cap_overflow_o = overflow_q;

`ifndef SYNTHESIS
  for (genvar p = 0; p < 2; p++) begin : gen_port_checks
    wr_port_a :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        wr_valid_o[p] |-> wr_o[p].addr[PortBit] == 1'(p) && wr_o[p].last && wr_o[p].len == '0);
  end
  rec_take_in_row_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni || clear_i) take |-> rows_left_q != '0);
  overflow_matches_count_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni || start_i)
      active_q |-> overflow_q == (count_q > cmd_i.desc.cap));
`endif

endmodule
