module irz_gemm_feed_job_queue (
    input  logic                                                  clk_i,
    input  logic                                                  rst_ni,
    input  logic                                                  flush_i,
    input  logic                                                  take_i,
    input  logic                                                  hit_i,
    input  logic                                                  last_i,
    input  irz_pkg::irz_bjob_t                                    job_i,
    input  logic               [irz_gemm_feed_pkg::GroupSeqW-1:0] group_seq_i,
    input  logic               [irz_gemm_feed_pkg::GroupSeqW-1:0] commit_seq_i,
    output logic                                                  stall_o,
    output logic                                                  held_valid_o,
    output logic                                                  queue_valid_o,
    output logic                                                  bjob_valid_o,
    input  logic                                                  bjob_ready_i,
    output irz_pkg::irz_bjob_t                                    bjob_o
);

  import irz_pkg::*;
  import irz_gemm_feed_pkg::*;

  localparam int unsigned JobDepth = 2;

  // the unit holds its newest job until the next b block of the k-group shows whether it was the
  // unit's last one, because group_done must be set on that job.
  logic held_valid_q;
  logic held_closed_q;
  queued_job_t held_q;
  irz_bjob_t empty_job;
  queued_job_t queue_head;
  logic queue_room;
  logic queue_valid;
  logic push;
  logic need_push;
  logic [GroupSeqW-1:0] behind;
  logic committed;
  /* verilator lint_off UNUSEDSIGNAL */
  logic [$clog2(JobDepth+1)-1:0] queue_count;
  /* verilator lint_on UNUSEDSIGNAL */

  always_comb begin
    empty_job = '0;
    empty_job.half = job_i.half;
    empty_job.group_buf = job_i.group_buf;
    empty_job.group_done = 1'b1;
  end

  always_comb begin
    if (hit_i) begin
      need_push = held_valid_q;
    end else if (last_i) begin
      need_push = held_valid_q && held_closed_q;
    end else begin
      need_push = 1'b0;
    end
  end

  assign stall_o = need_push && !queue_room;

  always_comb begin
    if (take_i) begin
      push = need_push || (held_valid_q && held_closed_q && queue_room && !hit_i && !last_i);
    end else begin
      push = held_valid_q && held_closed_q && queue_room;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      held_valid_q  <= 1'b0;
      held_closed_q <= 1'b0;
    end else if (flush_i) begin
      held_valid_q  <= 1'b0;
      held_closed_q <= 1'b0;
    end else begin
      if (take_i && (hit_i || last_i)) begin
        held_valid_q  <= 1'b1;
        held_closed_q <= last_i;
      end else if (push) begin
        held_valid_q  <= 1'b0;
        held_closed_q <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (take_i && hit_i) begin
      held_q.job <= job_i;
      held_q.seq <= group_seq_i;
    end else if (take_i && last_i) begin
      if (held_valid_q && !held_closed_q) begin
        held_q.job.group_done <= 1'b1;
      end else begin
        held_q.job <= empty_job;
        held_q.seq <= group_seq_i;
      end
    end
  end

  irz_fifo #(
      .T    (queued_job_t),
      .Depth(JobDepth)
  ) u_job_fifo (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (flush_i),
      .in_valid_i (push),
      .in_ready_o (queue_room),
      .in_data_i  (held_q),
      .out_valid_o(queue_valid),
      .out_ready_i(bjob_ready_i && bjob_valid_o),
      .out_data_o (queue_head),
      .count_o    (queue_count)
  );

  // the array lets a job without members release its buffer at once, even before the buffer is
  // loaded, which would count the release against the group still in that buffer. Such a job is
  // therefore held until its own group has been committed.
  assign behind = commit_seq_i - queue_head.seq;
  assign committed = (behind != '0) && !behind[GroupSeqW-1];
  assign bjob_o = queue_head.job;
  assign bjob_valid_o = queue_valid && !flush_i && ((queue_head.job.members != '0) || committed);

  assign held_valid_o = held_valid_q;
  assign queue_valid_o = queue_valid;

`ifndef SYNTHESIS
  logic job_waiting_q;
  irz_bjob_t job_held_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      job_waiting_q <= 1'b0;
    end else begin
      job_waiting_q <= bjob_valid_o && !bjob_ready_i && !flush_i;
    end
  end

  always_ff @(posedge clk_i) begin
    job_held_q <= bjob_o;
  end

  bjob_hold_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni || flush_i)
      job_waiting_q |-> bjob_valid_o && bjob_o == job_held_q);
`endif

endmodule
