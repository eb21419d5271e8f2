module irz_block_issue (
    input  logic                                             clk_i,
    input  logic                                             rst_ni,
    input  logic                                             flush_i,
    input  logic                                             job_valid_i,
    output logic                                             job_ready_o,
    input  irz_pkg::irz_bjob_t                               job_i,
    input  logic                   [                    1:0] group_full_i,
    output logic                                             slot_buf_o,
    output logic                   [irz_pkg::GroupSlotW-1:0] slot_o,
    input  logic                   [ irz_pkg::RawBlockW-1:0] slot_a_i,
    input  logic                   [                    3:0] slot_rmask_i,
    input  logic                   [irz_pkg::BlkRowTagW-1:0] slot_row_i,
    output logic                                             prod_valid_o,
    input  logic                                             prod_ready_i,
    output irz_pkg::irz_blk_prod_t                           prod_o,
    output logic                                             release_valid_o,
    output logic                                             release_buf_o,
    output logic                                             idle_o
);

  import irz_pkg::*;

  logic job_valid_q;
  logic [RawBlockW-1:0] b_q;
  logic [3:0] kmask_q;
  logic [3:0] cmask_q;
  logic [BlkColTagW-1:0] col_q;
  logic buf_q;
  logic half_q;
  logic group_done_q;
  logic [GroupSlots-1:0] members_q;
  logic [GroupSlots-1:0] first_member;
  logic fire;
  logic finishing;
  logic next_valid_q;
  irz_bjob_t next_q;
  logic take;
  logic current_free;
  logic load_next;
  logic load_input;
  irz_bjob_t load_job;

  // lowest pending member
  assign first_member = members_q & (~members_q + GroupSlots'(1));

  always_comb begin
    slot_o = '0;
    for (int unsigned s = 0; s < GroupSlots; s++) begin
      if (first_member[s]) begin
        slot_o = GroupSlotW'(s);
      end
    end
  end

  assign slot_buf_o = buf_q;
  assign prod_valid_o = job_valid_q & (|members_q) & group_full_i[buf_q];
  assign fire = prod_valid_o & prod_ready_i;
  // a job without members still waits for its group, so its release is not counted against the
  // group that last held the buffer
  assign finishing = job_valid_q & group_full_i[buf_q] &
                     ((members_q == '0) | (fire & (members_q == first_member)));

  // the next job waits in its own register, so the ready is a flop and never sees the
  // accumulator's ready of the same cycle
  assign job_ready_o = ~next_valid_q;
  assign take = job_valid_i & ~next_valid_q;
  assign current_free = ~job_valid_q | finishing;
  assign load_next = current_free & next_valid_q;
  assign load_input = current_free & take;
  assign load_job = next_valid_q ? next_q : job_i;

  assign prod_o.a = slot_a_i;
  assign prod_o.b = b_q;
  assign prod_o.kmask = kmask_q;
  assign prod_o.rmask = slot_rmask_i;
  assign prod_o.cmask = cmask_q;
  assign prod_o.spmv = 1'b0;
  assign prod_o.tag.half = half_q;
  assign prod_o.tag.row = slot_row_i;
  assign prod_o.tag.col = col_q;

  assign release_valid_o = finishing & group_done_q;
  assign release_buf_o = buf_q;

  // stationary B job
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      job_valid_q <= 1'b0;
      members_q   <= '0;
    end else if (flush_i) begin
      job_valid_q <= 1'b0;
      members_q   <= '0;
    end else if (load_next || load_input) begin
      job_valid_q <= 1'b1;
      members_q   <= load_job.members;
    end else if (finishing) begin
      job_valid_q <= 1'b0;
      members_q   <= '0;
    end else if (fire) begin
      members_q <= members_q & ~first_member;
    end
  end

  always_ff @(posedge clk_i) begin
    if (load_next || load_input) begin
      b_q <= load_job.b;
      kmask_q <= load_job.kmask;
      cmask_q <= load_job.cmask;
      col_q <= load_job.col;
      buf_q <= load_job.group_buf;
      half_q <= load_job.half;
      group_done_q <= load_job.group_done;
    end
  end

  // next job
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      next_valid_q <= 1'b0;
    end else if (flush_i || load_next) begin
      next_valid_q <= 1'b0;
    end else if (take && !current_free) begin
      next_valid_q <= 1'b1;
    end
  end

  always_ff @(posedge clk_i) begin
    if (take && !current_free) begin
      next_q <= job_i;
    end
  end

  assign idle_o = ~job_valid_q & ~next_valid_q;

`ifndef SYNTHESIS
  job_hold_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni || flush_i)
      job_valid_i && !job_ready_o |=> job_valid_i && $stable(
      job_i
  ));
  members_only_with_job_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !job_valid_q |-> members_q == '0);
  next_behind_current_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) next_valid_q |-> job_valid_q);
  fire_one_member_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) fire |-> $onehot(first_member));
`endif

endmodule
