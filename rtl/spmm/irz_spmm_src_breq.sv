module irz_spmm_src_breq #(
    parameter irz_pkg::irz_cfg_t Cfg = irz_pkg::IrzDefaultCfg
) (
    input  logic                                                clk_i,
    input  logic                                                rst_ni,
    input  logic                                                flush_i,
    input  logic                        [irz_pkg::AxiAddrW-1:0] colidx_base_i,
    input  logic                        [ irz_pkg::BlkDimW-1:0] panel_i,
    input  logic                        [ irz_pkg::BlkDimW-1:0] nb_i,
    input  logic                        [ irz_pkg::BlkDimW-1:0] kb_last_i,
    input  logic                        [                  3:0] kmask_edge_i,
    output logic                                                busy_o,
    // block rows with at least one block
    input  logic                                                row_valid_i,
    output logic                                                row_ready_o,
    input  irz_pkg::irz_spmv_row_t                              row_i,
    output logic                                                idx_req_valid_o,
    input  logic                                                idx_req_ready_i,
    output irz_pkg::irz_spmv_idx_req_t                          idx_req_o,
    input  logic                                                idx_valid_i,
    output logic                                                idx_ready_o,
    // a single context is used, so the context field is not looked at
    /* verilator lint_off UNUSEDSIGNAL */
    input  irz_pkg::irz_spmv_idx_beat_t                         idx_i,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic                                                breq_valid_o,
    input  logic                                                breq_ready_i,
    output irz_pkg::irz_spmm_breq_t                             breq_o
);

  import irz_pkg::*;

  localparam int unsigned RowDepth = 4;
  // a pass record for every index request that the channel can hold in flight, and two beats
  localparam int unsigned IdxRequests = rd_quota(Cfg, int'(RdMetaIdx)) * Cfg.NumRdPorts;
  localparam int unsigned PassDepth = (IdxRequests > 16) ? IdxRequests : 16;
  localparam int unsigned BeatDepth = 2 * PassDepth;
  localparam int unsigned IndexW = BlkDimW;
  localparam int unsigned BeatCountW = $clog2(BeatDepth + 1);
  localparam int unsigned IndexBytes = 4;
  localparam int unsigned GranuleIdx = GranuleBytes / IndexBytes;
  localparam int unsigned IndexLsb = $clog2(IndexBytes);
  localparam int unsigned BeatLsb = $clog2(BeatBytes);
  localparam int unsigned GranuleLsb = $clog2(GranuleBytes);
  localparam logic [SpmvCtxW-1:0] SpmmCtx = '0;
  localparam int unsigned ColCountW = AccAddrW + 1;

  typedef struct packed {
    logic [BlkDimW-1:0]   col_first;
    logic [ColCountW-1:0] col_count;
    logic [BlkIdxW-1:0]   count;
  } pass_t;

  typedef struct packed {
    logic              first;
    logic              last;
    logic [IndexW-1:0] index;
  } slot_word_t;

  typedef slot_word_t [IdxPerBeat-1:0] slot_beat_t;

  // row queue
  logic                                   head_valid;
  logic                                   head_pop;
  // the row number is not needed for the requests
  /* verilator lint_off UNUSEDSIGNAL */
  irz_spmv_row_t                          head;
  logic          [$clog2(RowDepth+1)-1:0] head_count;
  /* verilator lint_on UNUSEDSIGNAL */

  irz_fifo #(
      .T    (irz_spmv_row_t),
      .Depth(RowDepth)
  ) u_rows (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (flush_i),
      .in_valid_i (row_valid_i),
      .in_ready_o (row_ready_o),
      .in_data_i  (row_i),
      .out_valid_o(head_valid),
      .out_ready_i(head_pop),
      .out_data_o (head),
      .count_o    (head_count)
  );

  // request walk over the passes of a row
  logic                               walk_valid_q;
  logic              [  AxiAddrW-1:0] walk_base_q;
  // index addresses are word aligned
  /* verilator lint_off UNUSEDSIGNAL */
  logic              [  AxiAddrW-1:0] walk_addr_q;
  /* verilator lint_on UNUSEDSIGNAL */
  logic              [   BlkIdxW-1:0] walk_count_q;
  logic              [   BlkIdxW-1:0] walk_left_q;
  logic                               walk_pass_start_q;
  logic              [   BlkDimW-1:0] walk_col_base_q;
  logic              [   BlkDimW-1:0] walk_col_left_q;
  logic                               walk_last_pass;
  logic              [ IdxCountW-1:0] to_granule;
  logic              [ IdxCountW-1:0] take;
  logic              [   IdxPosW-1:0] first_pos;
  logic              [           1:0] len;
  logic                               pass_end;
  logic                               issue;
  logic                               beat_room;
  logic                               pass_room;
  logic              [  AxiAddrW-1:0] head_addr;

  logic              [BeatCountW-1:0] resv_q;
  logic                               beat_pop;

  logic                               idx_req_valid_q;
  irz_spmv_idx_req_t                  idx_req_q;

  assign to_granule = IdxCountW'(GranuleIdx) - IdxCountW'(walk_addr_q[GranuleLsb-1:IndexLsb]);
  assign take = (walk_left_q < BlkIdxW'(to_granule)) ? IdxCountW'(walk_left_q) : to_granule;
  assign first_pos = walk_addr_q[BeatLsb-1:IndexLsb];
  assign len = 2'((IdxCountW'(first_pos) + take - IdxCountW'(1)) >> IdxPosW);
  assign pass_end = (walk_left_q == BlkIdxW'(take));
  assign walk_last_pass = (walk_col_left_q <= panel_i);

  // room for the longest burst, so the check does not wait on the request length
  assign beat_room = (resv_q <= BeatCountW'(BeatDepth - MaxBurstBeats));
  assign issue = walk_valid_q && beat_room && pass_room && (!idx_req_valid_q || idx_req_ready_i) &&
      !flush_i;

  assign head_pop = head_valid && (!walk_valid_q || (issue && pass_end && walk_last_pass)) &&
      !flush_i;
  assign head_addr = colidx_base_i + {29'd0, head.first, 2'd0};

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      walk_valid_q <= 1'b0;
    end else if (flush_i) begin
      walk_valid_q <= 1'b0;
    end else if (head_pop) begin
      walk_valid_q <= 1'b1;
    end else if (issue && pass_end && walk_last_pass) begin
      walk_valid_q <= 1'b0;
    end
  end

  always_ff @(posedge clk_i) begin
    if (head_pop) begin
      walk_base_q <= head_addr;
      walk_addr_q <= head_addr;
      walk_count_q <= head.count;
      walk_left_q <= head.count;
      walk_pass_start_q <= 1'b1;
      walk_col_base_q <= '0;
      walk_col_left_q <= nb_i;
    end else if (issue && pass_end) begin
      walk_addr_q <= walk_base_q;
      walk_left_q <= walk_count_q;
      walk_pass_start_q <= 1'b1;
      walk_col_base_q <= walk_col_base_q + panel_i;
      walk_col_left_q <= walk_col_left_q - panel_i;
    end else if (issue) begin
      walk_addr_q <= {walk_addr_q[AxiAddrW-1:8] + 1'b1, 8'd0};
      walk_left_q <= walk_left_q - BlkIdxW'(take);
      walk_pass_start_q <= 1'b0;
    end
  end

  // request register
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      idx_req_valid_q <= 1'b0;
    end else if (flush_i) begin
      idx_req_valid_q <= 1'b0;
    end else if (issue) begin
      idx_req_valid_q <= 1'b1;
    end else if (idx_req_ready_i) begin
      idx_req_valid_q <= 1'b0;
    end
  end

  always_ff @(posedge clk_i) begin
    if (issue) begin
      idx_req_q <= '{
          ctx: SpmmCtx,
          addr: {walk_addr_q[AxiAddrW-1:BeatLsb], BeatLsb'(0)},
          len: len,
          first_pos: first_pos,
          count: take,
          row_start: walk_pass_start_q
      };
    end
  end

  assign idx_req_valid_o = idx_req_valid_q && !flush_i;
  assign idx_req_o = idx_req_q;

  // beat reservations
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      resv_q <= '0;
    end else if (flush_i) begin
      resv_q <= '0;
    end else begin
      resv_q <= resv_q + (issue ? BeatCountW'(len) + BeatCountW'(1) : '0) - BeatCountW'(beat_pop);
    end
  end

  // pass records, one per pass in issue order
  logic                            pass_valid;
  logic                            pass_pop;
  pass_t                           pass_in;
  pass_t                           pass;
  logic  [$clog2(PassDepth+1)-1:0] pass_count;

  assign pass_in.col_first = walk_col_base_q;
  assign pass_in.col_count = walk_last_pass ? ColCountW'(walk_col_left_q) : ColCountW'(panel_i);
  assign pass_in.count = walk_count_q;

  irz_fifo_ram #(
      .T    (pass_t),
      .Depth(PassDepth)
  ) u_passes (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (flush_i),
      .in_valid_i (issue && walk_pass_start_q),
      .in_ready_o (pass_room),
      .in_data_i  (pass_in),
      .out_valid_o(pass_valid),
      .out_ready_i(pass_pop),
      .out_data_o (pass),
      .count_o    (pass_count)
  );

  // index beats, stored as 512-bit words so that the queue tiles onto register file macros.
  // Checked indices are below kb, at most 2^29, so the top two bits of each word carry the flags.
  logic                        slot_in_ready;
  logic                        slot_valid;
  slot_beat_t                  slot_in;
  slot_beat_t                  slot;
  logic       [BeatCountW-1:0] beat_count;
  logic       [   IdxPosW-1:0] beat_first_pos;

  always_comb begin
    for (int i = 0; i < IdxPerBeat; i++) begin
      slot_in[i] = '{
          first: (IdxPosW'(i) == idx_i.first_pos),
          last: (IdxPosW'(i) == idx_i.last_pos),
          index: IndexW'(idx_i.index[i])
      };
    end
  end

  // beats only answer requests, so nothing is taken in reset or between commands
  assign idx_ready_o = slot_in_ready && (resv_q != '0) && !flush_i;

  irz_fifo_ram #(
      .T    (slot_beat_t),
      .Depth(BeatDepth)
  ) u_beats (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (flush_i),
      .in_valid_i (idx_valid_i && idx_ready_o),
      .in_ready_o (slot_in_ready),
      .in_data_i  (slot_in),
      .out_valid_o(slot_valid),
      .out_ready_i(beat_pop),
      .out_data_o (slot),
      .count_o    (beat_count)
  );

  always_comb begin
    beat_first_pos = '0;
    for (int i = 0; i < IdxPerBeat; i++) begin
      if (slot[i].first) begin
        beat_first_pos = beat_first_pos | IdxPosW'(i);
      end
    end
  end

  // one index per cycle
  logic                           mid_beat_q;
  logic           [  IdxPosW-1:0] pos_q;
  logic           [  IdxPosW-1:0] pos;
  logic                           mid_pass_q;
  logic           [  BlkIdxW-1:0] rem_q;
  logic           [  BlkIdxW-1:0] rem;
  logic                           pass_last;
  logic                           step;
  logic                           sel_valid_q;
  logic           [  BlkDimW-1:0] sel_k_q;
  logic           [  BlkDimW-1:0] sel_col_first_q;
  logic           [ColCountW-1:0] sel_col_count_q;
  logic                           sel_move;
  logic                           breq_valid_q;
  irz_spmm_breq_t                 breq_q;
  logic                           out_free;

  assign pos = mid_beat_q ? pos_q : beat_first_pos;
  assign rem = mid_pass_q ? rem_q : pass.count;
  assign pass_last = (rem == BlkIdxW'(1));

  assign out_free = !breq_valid_q || breq_ready_i;
  assign sel_move = sel_valid_q && out_free;
  assign step = slot_valid && pass_valid && (!sel_valid_q || out_free) && !flush_i;
  assign beat_pop = step && slot[pos].last;
  assign pass_pop = step && pass_last;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      mid_beat_q <= 1'b0;
      pos_q <= '0;
      mid_pass_q <= 1'b0;
      rem_q <= '0;
      sel_valid_q <= 1'b0;
      breq_valid_q <= 1'b0;
    end else if (flush_i) begin
      mid_beat_q   <= 1'b0;
      mid_pass_q   <= 1'b0;
      sel_valid_q  <= 1'b0;
      breq_valid_q <= 1'b0;
    end else begin
      if (step) begin
        mid_beat_q <= !beat_pop;
        pos_q <= pos + 1'b1;
        mid_pass_q <= !pass_last;
        rem_q <= rem - 1'b1;
      end
      if (step) begin
        sel_valid_q <= 1'b1;
      end else if (sel_move) begin
        sel_valid_q <= 1'b0;
      end
      if (sel_move) begin
        breq_valid_q <= 1'b1;
      end else if (breq_ready_i) begin
        breq_valid_q <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (step) begin
      sel_k_q <= BlkDimW'(slot[pos].index);
      sel_col_first_q <= pass.col_first;
      sel_col_count_q <= pass.col_count;
    end
    if (sel_move) begin
      breq_q <= '{
          k: sel_k_q,
          kmask: (sel_k_q == kb_last_i) ? kmask_edge_i : 4'hF,
          col_first: sel_col_first_q,
          col_count: sel_col_count_q
      };
    end
  end

  assign breq_valid_o = breq_valid_q && !flush_i;
  assign breq_o = breq_q;

  assign busy_o = head_valid || walk_valid_q || idx_req_valid_q || (resv_q != '0) ||
      (pass_count != '0) || sel_valid_q || breq_valid_q;

`ifndef SYNTHESIS
  logic [IdxPerBeat-1:0] slot_firsts;

  always_comb begin
    for (int i = 0; i < IdxPerBeat; i++) begin
      slot_firsts[i] = slot[i].first;
    end
  end

  idx_req_hold_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni || flush_i)
      idx_req_valid_o && !idx_req_ready_i |=> idx_req_valid_o && $stable(
      idx_req_o
  ));
  breq_hold_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni || flush_i)
      breq_valid_o && !breq_ready_i |=> breq_valid_o && $stable(
      breq_o
  ));
  req_in_granule_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni || flush_i)
      issue |-> (take != '0) && (32'(first_pos) + 32'(take) <= 32'(IdxPerBeat) * (32'(len) + 1)) &&
      (32'(walk_addr_q[7:6]) + 32'(len) <= 32'(MaxBurstBeats - 1)));
  row_has_blocks_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni || flush_i)
      row_valid_i && row_ready_o |-> row_i.count != '0);
  beat_reserved_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni || flush_i)
      32'(beat_count) <= 32'(resv_q) && (!idx_valid_i || slot_in_ready));
  beat_has_pass_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni || flush_i)
      slot_valid |-> pass_valid || (pass_count != '0));
  pass_ends_with_beat_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni || flush_i)
      step && pass_last |-> slot[pos].last);
  index_fits_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni || flush_i)
      idx_valid_i && idx_ready_o |-> idx_i.first_pos <= idx_i.last_pos &&
      (idx_i.index[idx_i.last_pos] >> IndexW) == '0);
  one_first_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni || flush_i) slot_valid |-> $onehot(
      slot_firsts
  ));
  resv_bound_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) 32'(resv_q) <= BeatDepth);
`endif

endmodule
