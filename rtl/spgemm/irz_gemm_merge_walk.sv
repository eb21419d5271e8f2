module irz_gemm_merge_walk #(
    parameter irz_pkg::irz_cfg_t Cfg = irz_pkg::IrzDefaultCfg,
    localparam int unsigned ColEndW = irz_pkg::BlkDimW + 1
) (
    input  logic                                            clk_i,
    input  logic                                            rst_ni,
    input  logic                                            flush_i,
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic                    [irz_pkg::AxiAddrW-1:0] colidx_base_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                    [ irz_pkg::BlkDimW-1:0] nb_i,
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic                    [                 63:0] b_nnz_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                                            range_job_valid_i,
    output logic                                            range_job_ready_o,
    input  logic                    [ irz_pkg::BlkIdxW-1:0] range_job_first_i,
    input  logic                    [ irz_pkg::BlkIdxW-1:0] range_job_count_i,
    input  logic                    [ irz_pkg::BlkDimW-1:0] range_job_col_base_i,
    input  logic                    [          ColEndW-1:0] range_job_col_end_i,
    output logic                                            range_valid_o,
    input  logic                                            range_ready_i,
    output logic                    [ irz_pkg::BlkIdxW-1:0] range_first_o,
    output logic                    [ irz_pkg::BlkIdxW-1:0] range_count_o,
    output logic                                            range_beyond_valid_o,
    output logic                    [ irz_pkg::BlkDimW-1:0] range_beyond_o,
    input  logic                                            col_job_valid_i,
    output logic                                            col_job_ready_o,
    input  logic                    [ irz_pkg::BlkIdxW-1:0] col_job_first_i,
    input  logic                    [ irz_pkg::BlkIdxW-1:0] col_job_count_i,
    output logic                                            bcol_valid_o,
    input  logic                                            bcol_ready_i,
    output irz_pkg::irz_gemm_bcol_t                         bcol_o,
    output logic                                            rd_req_valid_o,
    input  logic                                            rd_req_ready_i,
    output irz_pkg::irz_rd_req_t                            rd_req_o,
    input  logic                                            rd_rsp_valid_i,
    output logic                                            rd_rsp_ready_o,
    input  irz_pkg::irz_rd_rsp_t                            rd_rsp_i,
    output logic                                            err_valid_o,
    output irz_pkg::irz_err_t                               err_o,
    output logic                                            idle_o
);

  import irz_pkg::*;

  localparam int unsigned ElemW = AxiAddrW - 2;
  localparam int unsigned BeatW = ElemW - IdxPosW;
  localparam int unsigned Lanes = IdxPerBeat;
  localparam int unsigned LaneCountW = $clog2(Lanes + 1);
  localparam int unsigned JobDepth = 64;
  localparam int unsigned JobW = 256;
  localparam int unsigned BcolDepth = 2;
  localparam int unsigned InDepth = 2;
  localparam int unsigned OutstandingW = $clog2(4 * Cfg.RdIds + 1);

  typedef logic [Lanes-1:0][31:0] index_beat_t;

  typedef struct packed {
    logic               range;
    logic [BlkIdxW-1:0] first;
    logic [BlkIdxW-1:0] count;
    logic [BlkDimW-1:0] col_base;
    logic [ColEndW-1:0] col_end;
  } job_t;

  typedef struct packed {
    logic               range;
    logic               shared;
    logic [ElemW-1:0]   e0;
    logic [ElemW-1:0]   e1;
    logic [BlkIdxW-1:0] first;
    logic [BlkDimW-1:0] col_base;
    logic [ColEndW-1:0] col_end;
  } walk_body_t;

  typedef struct packed {
    logic [JobW-$bits(walk_body_t)-1:0] pad;
    walk_body_t                         body;
  } walk_t;

  // job setup
  job_t                                     range_job_in;
  job_t                                     col_job_in;
  logic                                     range_head_valid;
  job_t                                     range_head;
  logic                                     col_head_valid;
  job_t                                     col_head;
  logic                                     halt_q;
  logic                                     setup_move;
  logic                                     job_take_range;
  logic                                     job_take_col;
  logic                                     a_valid_q;
  job_t                                     a_q;
  logic                                     b_valid_q;
  logic           [              ElemW-1:0] b_e0_q;
  logic           [            BlkIdxW-1:0] b_count_minus_q;
  logic                                     c_valid_q;
  walk_body_t                               c_q;

  // burst issue
  logic                                     gen_valid_q;
  logic                                     prev_valid_q;
  logic           [              BeatW-1:0] prev_beat_q;
  logic                                     shared;
  logic                                     gen_need;
  walk_body_t                               walk_in;
  logic           [              BeatW-1:0] gen_beat_q;
  logic           [              BeatW-1:0] gen_last_q;
  logic                                     gen_final;
  logic                                     gen_take;
  logic                                     req_fire;
  logic           [       OutstandingW-1:0] outstanding_q;
  logic                                     walk_ready;
  logic                                     walk_valid;
  /* verilator lint_off UNUSEDSIGNAL */
  walk_t                                    walk_word;
  job_t                                     b_q;
  logic           [ $clog2(JobDepth+1)-1:0] walk_fill;
  logic           [$clog2(BcolDepth+1)-1:0] bcol_fill;
  logic           [  $clog2(InDepth+1)-1:0] range_in_fill;
  logic           [  $clog2(InDepth+1)-1:0] col_in_fill;
  /* verilator lint_on UNUSEDSIGNAL */
  walk_body_t                               job;
  logic                                     walk_pop;

  // beat tracking
  logic                                     rsp_fire;
  logic                                     rsp_keep;
  logic                                     reuse;
  logic                                     r1_room;
  logic                                     beat_load;
  index_beat_t                              last_index_q;
  logic                                     last_err_q;
  logic                                     beat_first_q;
  logic           [              BeatW-1:0] beat_next_q;
  logic           [              BeatW-1:0] beat_addr;
  logic                                     beat_final;
  logic           [            IdxPosW-1:0] beat_lo;
  logic           [            IdxPosW-1:0] beat_hi;

  // check stage
  logic                                     r1_valid_q;
  index_beat_t                              r1_index_q;
  logic                                     r1_err_q;
  logic           [            IdxPosW-1:0] r1_lo_q;
  logic           [            IdxPosW-1:0] r1_hi_q;
  logic           [              BeatW-1:0] r1_beat_q;
  logic                                     r1_first_q;
  logic                                     r1_final_q;
  logic                                     r1_range_q;
  logic           [            BlkIdxW-1:0] r1_job_first_q;
  logic           [            BlkDimW-1:0] r1_col_base_q;
  logic           [            ColEndW-1:0] r1_col_end_q;
  logic                                     r1_move;
  logic           [                   31:0] prev_q;
  logic           [              Lanes-1:0] lane_valid;
  logic           [              Lanes-1:0] lane_bad;
  logic           [              Lanes-1:0] lane_below;
  logic           [              Lanes-1:0] lane_inside;
  logic           [              Lanes-1:0] lane_beyond;
  logic           [              Lanes-1:0] beyond_pick;
  logic           [            BlkDimW-1:0] beyond_col;
  logic                                     r2_beyond_has_q;
  logic           [            BlkDimW-1:0] r2_beyond_q;
  logic                                     beyond_has_q;
  logic           [            BlkDimW-1:0] beyond_q;

  // emit stage
  logic                                     r2_valid_q;
  index_beat_t                              r2_index_q;
  logic                                     r2_err_q;
  logic           [              Lanes-1:0] r2_valid_mask_q;
  logic           [              Lanes-1:0] r2_bad_q;
  logic           [         LaneCountW-1:0] r2_below_q;
  logic           [         LaneCountW-1:0] r2_inside_q;
  logic           [              BeatW-1:0] r2_beat_q;
  logic                                     r2_first_q;
  logic                                     r2_final_q;
  logic                                     r2_range_q;
  logic           [            BlkIdxW-1:0] r2_job_first_q;
  logic           [              Lanes-1:0] r2_sent_q;
  logic           [              Lanes-1:0] r2_left;
  logic           [              Lanes-1:0] r2_pick;
  logic           [            IdxPosW-1:0] r2_pick_lane;
  logic           [              Lanes-1:0] bad_pick;
  logic           [            IdxPosW-1:0] bad_lane;
  logic                                     r2_live;
  logic                                     r2_fault;
  logic                                     r2_done;
  logic                                     bcol_room;
  logic                                     bcol_push;
  irz_gemm_bcol_t                           bcol_in;
  logic           [            BlkIdxW-1:0] skip_q;
  logic           [            BlkIdxW-1:0] inside_q;
  logic           [            BlkIdxW-1:0] skip_sum;
  logic           [            BlkIdxW-1:0] inside_sum;
  logic                                     res_valid_q;
  logic           [            BlkIdxW-1:0] res_first_q;

  // job inputs
  irz_fifo #(
      .T    (job_t),
      .Depth(InDepth)
  ) u_range_in (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (flush_i),
      .in_valid_i (range_job_valid_i),
      .in_ready_o (range_job_ready_o),
      .in_data_i  (range_job_in),
      .out_valid_o(range_head_valid),
      .out_ready_i(job_take_range),
      .out_data_o (range_head),
      .count_o    (range_in_fill)
  );

  irz_fifo #(
      .T    (job_t),
      .Depth(InDepth)
  ) u_col_in (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (flush_i),
      .in_valid_i (col_job_valid_i),
      .in_ready_o (col_job_ready_o),
      .in_data_i  (col_job_in),
      .out_valid_o(col_head_valid),
      .out_ready_i(job_take_col),
      .out_data_o (col_head),
      .count_o    (col_in_fill)
  );

  assign range_job_in = '{
          range: 1'b1,
          first: range_job_first_i,
          count: range_job_count_i,
          col_base: range_job_col_base_i,
          col_end: range_job_col_end_i
      };
  assign col_job_in = '{
          range: 1'b0,
          first: col_job_first_i,
          count: col_job_count_i,
          col_base: '0,
          col_end: '0
      };

  // range walks first
  assign job_take_range = setup_move && range_head_valid;
  assign job_take_col = setup_move && !range_head_valid && col_head_valid;

  assign gen_final = (gen_beat_q[BeatW-1:2] == gen_last_q[BeatW-1:2]);
  assign req_fire = rd_req_valid_o && rd_req_ready_i;
  assign gen_take = c_valid_q && walk_ready && !halt_q && (!gen_valid_q || (req_fire && gen_final));

  // a walk that starts in the beat where the previous one ended reuses that beat
  assign shared = prev_valid_q && (c_q.e0[ElemW-1:IdxPosW] == prev_beat_q);
  assign gen_need = !shared || (c_q.e1[ElemW-1:IdxPosW] != prev_beat_q);

  always_comb begin
    walk_in = c_q;
    walk_in.shared = shared;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      prev_valid_q <= 1'b0;
    end else if (flush_i) begin
      prev_valid_q <= 1'b0;
    end else if (gen_take) begin
      prev_valid_q <= 1'b1;
    end
  end

  always_ff @(posedge clk_i) begin
    if (gen_take) begin
      prev_beat_q <= c_q.e1[ElemW-1:IdxPosW];
    end
  end
  assign setup_move = !c_valid_q || gen_take;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      a_valid_q <= 1'b0;
      b_valid_q <= 1'b0;
      c_valid_q <= 1'b0;
    end else if (flush_i) begin
      a_valid_q <= 1'b0;
      b_valid_q <= 1'b0;
      c_valid_q <= 1'b0;
    end else if (setup_move) begin
      a_valid_q <= job_take_range || job_take_col;
      b_valid_q <= a_valid_q;
      c_valid_q <= b_valid_q;
    end
  end

  // element addresses of the first and last index
  always_ff @(posedge clk_i) begin
    if (setup_move) begin
      a_q <= range_head_valid ? range_head : col_head;
      b_q <= a_q;
      b_e0_q <= colidx_base_i[AxiAddrW-1:2] + ElemW'(a_q.first);
      b_count_minus_q <= a_q.count - 1'b1;
      c_q <= '{
          range: b_q.range,
          shared: 1'b0,
          e0: b_e0_q,
          e1: b_e0_q + ElemW'(b_count_minus_q),
          first: b_q.first,
          col_base: b_q.col_base,
          col_end: b_q.col_end
      };
    end
  end

  // bursts inside one granule, up to four beats
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      gen_valid_q <= 1'b0;
    end else if (flush_i || halt_q) begin
      gen_valid_q <= 1'b0;
    end else if (gen_take) begin
      gen_valid_q <= gen_need;
    end else if (req_fire && gen_final) begin
      gen_valid_q <= 1'b0;
    end
  end

  always_ff @(posedge clk_i) begin
    if (gen_take) begin
      gen_beat_q <= c_q.e0[ElemW-1:IdxPosW] + BeatW'(shared);
      gen_last_q <= c_q.e1[ElemW-1:IdxPosW];
    end else if (req_fire) begin
      gen_beat_q <= {gen_beat_q[BeatW-1:2] + 1'b1, 2'b00};
    end
  end

  assign rd_req_valid_o = gen_valid_q && !halt_q;
  assign rd_req_o.addr  = {gen_beat_q, 6'b0};
  assign rd_req_o.len   = gen_final ? (gen_last_q[1:0] - gen_beat_q[1:0]) : ~gen_beat_q[1:0];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      outstanding_q <= '0;
    end else if (flush_i) begin
      outstanding_q <= '0;
    end else if (req_fire && !(rsp_fire && rd_rsp_i.last)) begin
      outstanding_q <= outstanding_q + 1'b1;
    end else if (!req_fire && rsp_fire && rd_rsp_i.last) begin
      outstanding_q <= outstanding_q - 1'b1;
    end
  end

  irz_fifo_ram #(
      .T    (walk_t),
      .Depth(JobDepth)
  ) u_walk_fifo (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (flush_i),
      .in_valid_i (gen_take),
      .in_ready_o (walk_ready),
      .in_data_i  (walk_t'{pad: '0, body: walk_in}),
      .out_valid_o(walk_valid),
      .out_ready_i(walk_pop),
      .out_data_o (walk_word),
      .count_o    (walk_fill)
  );

  assign job = walk_word.body;

  // beats of the oldest walk
  assign beat_addr = beat_first_q ? job.e0[ElemW-1:IdxPosW] : beat_next_q;
  assign beat_final = (beat_addr == job.e1[ElemW-1:IdxPosW]);
  assign beat_lo = beat_first_q ? job.e0[IdxPosW-1:0] : '0;
  assign beat_hi = beat_final ? job.e1[IdxPosW-1:0] : '1;

  assign reuse = walk_valid && job.shared && beat_first_q;
  assign r1_room = !r1_valid_q || r1_move;
  assign rd_rsp_ready_o = flush_i || halt_q || (walk_valid && !reuse && r1_room);
  assign rsp_fire = rd_rsp_valid_i && rd_rsp_ready_o;
  assign rsp_keep = rsp_fire && !flush_i && !halt_q;
  assign beat_load = rsp_keep || (reuse && r1_room && !flush_i && !halt_q);
  assign walk_pop = beat_load && beat_final;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      beat_first_q <= 1'b1;
    end else if (flush_i) begin
      beat_first_q <= 1'b1;
    end else if (beat_load) begin
      beat_first_q <= beat_final;
    end
  end

  always_ff @(posedge clk_i) begin
    if (beat_load) begin
      beat_next_q <= beat_addr + 1'b1;
    end
    if (rsp_keep) begin
      last_index_q <= rd_rsp_i.data;
      last_err_q   <= rd_rsp_i.err;
    end
  end

  always_ff @(posedge clk_i) begin
    if (beat_load) begin
      r1_index_q <= reuse ? last_index_q : rd_rsp_i.data;
      r1_err_q <= reuse ? last_err_q : rd_rsp_i.err;
      r1_lo_q <= beat_lo;
      r1_hi_q <= beat_hi;
      r1_beat_q <= beat_addr;
      r1_first_q <= beat_first_q;
      r1_final_q <= beat_final;
      r1_range_q <= job.range;
      r1_job_first_q <= job.first;
      r1_col_base_q <= job.col_base;
      r1_col_end_q <= job.col_end;
    end
  end

  // index checks per lane
  always_comb begin
    for (int l = 0; l < Lanes; l++) begin
      logic [31:0] pred;
      logic        has_pred;
      pred = (l == 0) ? prev_q : r1_index_q[(l>0)?l-1 : 0];
      has_pred = (IdxPosW'(l) > r1_lo_q) || ((l == 0) && !r1_first_q);
      lane_valid[l] = (IdxPosW'(l) >= r1_lo_q) && (IdxPosW'(l) <= r1_hi_q);
      lane_bad[l] = lane_valid[l] &&
          ((r1_index_q[l] >= {2'b00, nb_i}) || (has_pred && (r1_index_q[l] <= pred)));
      lane_below[l] = lane_valid[l] && (r1_index_q[l] < {2'b00, r1_col_base_q});
      lane_inside[l] = lane_valid[l] && !lane_below[l] && (r1_index_q[l] < {1'b0, r1_col_end_q});
      lane_beyond[l] = lane_valid[l] && (r1_index_q[l] >= {1'b0, r1_col_end_q});
    end
  end

  // lowest lane at or beyond the panel end; indices ascend, so it is the smallest such column
  assign beyond_pick = lane_beyond & (~lane_beyond + 1'b1);

  always_comb begin
    beyond_col = '0;
    for (int l = 0; l < Lanes; l++) begin
      if (beyond_pick[l]) begin
        beyond_col = r1_index_q[l][BlkDimW-1:0];
      end
    end
  end

  assign r1_move = r1_valid_q && (!r2_valid_q || r2_done);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      r1_valid_q <= 1'b0;
      r2_valid_q <= 1'b0;
    end else if (flush_i || halt_q) begin
      r1_valid_q <= 1'b0;
      r2_valid_q <= 1'b0;
    end else begin
      if (beat_load) begin
        r1_valid_q <= 1'b1;
      end else if (r1_move) begin
        r1_valid_q <= 1'b0;
      end
      if (r1_move) begin
        r2_valid_q <= 1'b1;
      end else if (r2_done) begin
        r2_valid_q <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (r1_move) begin
      prev_q <= r1_index_q[r1_hi_q];
      r2_index_q <= r1_index_q;
      r2_err_q <= r1_err_q;
      r2_valid_mask_q <= lane_valid;
      r2_bad_q <= lane_bad;
      r2_below_q <= LaneCountW'($countones(lane_below));
      r2_inside_q <= LaneCountW'($countones(lane_inside));
      r2_beyond_has_q <= lane_beyond != '0;
      r2_beyond_q <= beyond_col;
      r2_beat_q <= r1_beat_q;
      r2_first_q <= r1_first_q;
      r2_final_q <= r1_final_q;
      r2_range_q <= r1_range_q;
      r2_job_first_q <= r1_job_first_q;
    end
  end

  // first bad lane
  assign bad_pick = r2_bad_q & (~r2_bad_q + 1'b1);

  always_comb begin
    bad_lane = '0;
    for (int l = 0; l < Lanes; l++) begin
      if (bad_pick[l]) begin
        bad_lane = IdxPosW'(l);
      end
    end
  end

  assign r2_live  = r2_valid_q && !halt_q;
  assign r2_fault = r2_live && (r2_err_q || (r2_bad_q != '0));

  // column serializer
  assign r2_left  = r2_valid_mask_q & ~r2_sent_q;
  assign r2_pick  = r2_left & (~r2_left + 1'b1);

  always_comb begin
    r2_pick_lane = '0;
    for (int l = 0; l < Lanes; l++) begin
      if (r2_pick[l]) begin
        r2_pick_lane = IdxPosW'(l);
      end
    end
  end

  assign bcol_push = r2_live && !r2_fault && !r2_range_q && bcol_room;
  assign bcol_in = '{
          col: r2_index_q[r2_pick_lane][BlkDimW-1:0],
          last: r2_final_q && (r2_left == r2_pick)
      };

  always_comb begin
    r2_done = 1'b0;
    if (r2_live) begin
      if (r2_fault) begin
        r2_done = 1'b1;
      end else if (r2_range_q) begin
        r2_done = !res_valid_q || range_ready_i;
      end else begin
        r2_done = bcol_push && (r2_left == r2_pick);
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      r2_sent_q <= '0;
    end else if (flush_i || r2_done) begin
      r2_sent_q <= '0;
    end else if (bcol_push) begin
      r2_sent_q <= r2_sent_q | r2_pick;
    end
  end

  irz_fifo #(
      .T    (irz_gemm_bcol_t),
      .Depth(BcolDepth)
  ) u_bcol_fifo (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (flush_i),
      .in_valid_i (bcol_push),
      .in_ready_o (bcol_room),
      .in_data_i  (bcol_in),
      .out_valid_o(bcol_valid_o),
      .out_ready_i(bcol_ready_i),
      .out_data_o (bcol_o),
      .count_o    (bcol_fill)
  );

  // in-panel subrange
  assign skip_sum   = (r2_first_q ? '0 : skip_q) + BlkIdxW'(r2_below_q);
  assign inside_sum = (r2_first_q ? '0 : inside_q) + BlkIdxW'(r2_inside_q);

  always_ff @(posedge clk_i) begin
    if (r2_done && r2_range_q && !r2_fault) begin
      skip_q   <= skip_sum;
      inside_q <= inside_sum;
      if (r2_first_q || !beyond_has_q) begin
        beyond_has_q <= r2_beyond_has_q;
        beyond_q <= r2_beyond_q;
      end
      if (r2_final_q) begin
        res_first_q <= r2_job_first_q;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      res_valid_q <= 1'b0;
    end else if (flush_i || halt_q) begin
      res_valid_q <= 1'b0;
    end else if (r2_done && r2_range_q && !r2_fault && r2_final_q) begin
      res_valid_q <= 1'b1;
    end else if (range_ready_i) begin
      res_valid_q <= 1'b0;
    end
  end

  assign range_valid_o = res_valid_q;
  assign range_first_o = res_first_q + skip_q;
  assign range_count_o = inside_q;
  assign range_beyond_valid_o = beyond_has_q;
  assign range_beyond_o = beyond_q;

  // index faults stop the walk until the kill
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      halt_q <= 1'b0;
      err_valid_o <= 1'b0;
    end else if (flush_i) begin
      halt_q <= 1'b0;
      err_valid_o <= 1'b0;
    end else begin
      halt_q <= halt_q || r2_fault;
      err_valid_o <= r2_fault && !r2_err_q && !halt_q;
    end
  end

  always_ff @(posedge clk_i) begin
    err_o.code <= StatusBadColidx;
    err_o.addr <= {r2_beat_q, bad_lane, 2'b00};
  end

  assign idle_o = !range_head_valid && !col_head_valid && !a_valid_q && !b_valid_q &&
      !c_valid_q && !gen_valid_q && (walk_fill == '0) && (outstanding_q == '0) && !r1_valid_q &&
      !r2_valid_q && !res_valid_q && !bcol_valid_o;

`ifndef SYNTHESIS
  property p_req_hold;
    @(posedge clk_i) disable iff (!rst_ni || flush_i || halt_q)
        rd_req_valid_o && !rd_req_ready_i |=> rd_req_valid_o && $stable(
        rd_req_o
    );
  endproperty
  assert property (p_req_hold);

  property p_req_in_granule;
    @(posedge clk_i) disable iff (!rst_ni)
        rd_req_valid_o |-> (2'(rd_req_o.addr[7:6]) + 3'(rd_req_o.len)) < 3'd4;
  endproperty
  assert property (p_req_in_granule);

  property p_rsp_has_walk;
    @(posedge clk_i) disable iff (!rst_ni) rsp_keep |-> walk_valid && !reuse;
  endproperty
  assert property (p_rsp_has_walk);

  property p_job_inside_b;
    @(posedge clk_i) disable iff (!rst_ni)
        a_valid_q |-> (65'(a_q.first) + 65'(a_q.count)) <= 65'(b_nnz_i);
  endproperty
  assert property (p_job_inside_b);

  property p_job_nonempty;
    @(posedge clk_i) disable iff (!rst_ni) a_valid_q |-> a_q.count != '0;
  endproperty
  assert property (p_job_nonempty);

  property p_bcol_hold;
    @(posedge clk_i) disable iff (!rst_ni || flush_i)
        bcol_valid_o && !bcol_ready_i |=> bcol_valid_o && $stable(
        bcol_o
    );
  endproperty
  assert property (p_bcol_hold);

  property p_range_hold;
    @(posedge clk_i) disable iff (!rst_ni || flush_i || halt_q)
        range_valid_o && !range_ready_i |=> range_valid_o && $stable(
        range_first_o
    );
  endproperty
  assert property (p_range_hold);
`endif

endmodule
