module irz_cmd_proc_formal
  import irz_cmd_pkg::*;
#(
    parameter int unsigned NumLive = 2,
    parameter int unsigned MaxSize = 4,
    localparam int unsigned NumErr = 2,
    localparam int unsigned SeqW = 5
) (
    input logic                              clk_i,
    input logic                              rst_ni,
    input logic               [NumLive-1:0]  access_i,
    input logic                              write_i,
    input logic               [        7:0]  offset_i,
    input logic               [       31:0]  wdata_i,
    input logic                              ram_grant_i,
    input logic               [   RowW-1:0]  ram_rdata_i,
    input logic                              check_done_i,
    input logic                              check_bad_i,
    input logic                              units_idle_i,
    input logic               [ NumErr-1:0]  err_valid_i,
    input irz_pkg::irz_status_e              err_code_i,
    input logic                              cap_overflow_i,
    input logic                              rec_ready_i,
    input logic                              rec_done_i,
    input logic                              rec_err_i
);

  // live queues
  logic                  [  NumLive-1:0]                refuse;
  logic                  [  NumLive-1:0][         31:0] rdata;
  logic                  [  NumLive-1:0][    SlotW-1:0] tail_slot;
  irz_pkg::axi_addr_t                                   cpl_base     [NumLive];
  logic                  [  NumLive-1:0][CplSlotW-1:0]  issue_slot;
  logic                  [  NumLive-1:0]                issue_phase;
  logic                  [  NumLive-1:0]                issue;

  // sequencer side, all 16 queues
  logic                  [NumQueues-1:0]                eligible;
  logic                  [NumQueues-1:0]                abort_work;
  logic                  [NumQueues-1:0]                aborting;
  logic                  [NumQueues-1:0][  WeightW-1:0] weight;
  logic                  [NumQueues-1:0][    SlotW-1:0] head_slot;
  logic                  [NumQueues-1:0][         31:0] head_seq;
  logic                  [NumQueues-1:0]                reserve;
  logic                  [NumQueues-1:0]                take;
  logic                  [NumQueues-1:0]                holder;
  logic                  [NumQueues-1:0]                running;

  logic                                                 ram_req;
  logic                  [ RamAddrW-1:0]                ram_addr;
  logic                                                 check_start;
  irz_pkg::irz_desc_t                                   check_desc;
  irz_pkg::irz_cmd_t                                    cmd;
  logic                                                 cmd_start;
  logic                                                 kill;
  irz_pkg::irz_err_t                                    err          [NumErr];
  logic                                                 done_valid;
  irz_cmd_done_t                                        done;
  logic                                                 issued;
  queue_idx_t                                           issued_queue;
  logic                                                 issued_halt;
  logic                                                 busy;
  queue_idx_t                                           busy_queue;
  logic                  [          7:0]                busy_opcode;
  logic                                                 rec_valid;
  irz_pkg::irz_rec_req_t                                rec;
  logic                  [NumQueues-1:0]                ack;
  logic                  [     IrqW-1:0]                irq_set;
  logic                                                 err_set;
  irz_pkg::irz_status_e                                 err_code;
  queue_idx_t                                           err_queue;
  irz_pkg::axi_addr_t                                   err_addr;
  irz_pkg::axi_addr_t                                   done_base;
  logic                  [ CplSlotW-1:0]                done_slot;
  logic                                                 done_phase;

  for (genvar q = 0; q < NumLive; q++) begin : gen_live
    irz_cmd_queue u_queue (
        .clk_i        (clk_i),
        .rst_ni       (rst_ni),
        .access_i     (access_i[q]),
        .write_i      (write_i),
        .offset_i     (offset_i),
        .wdata_i      (wdata_i),
        .refuse_o     (refuse[q]),
        .rdata_o      (rdata[q]),
        .tail_slot_o  (tail_slot[q]),
        .holder_i     (holder[q]),
        .running_i    (running[q]),
        .reserve_i    (reserve[q]),
        .take_i       (take[q]),
        .issue_i      (issue[q]),
        .halt_i       (issued_halt),
        .ack_i        (ack[q]),
        .eligible_o   (eligible[q]),
        .abort_work_o (abort_work[q]),
        .aborting_o   (aborting[q]),
        .weight_o     (weight[q]),
        .head_slot_o  (head_slot[q]),
        .head_seq_o   (head_seq[q]),
        .cpl_base_o   (cpl_base[q]),
        .issue_slot_o (issue_slot[q]),
        .issue_phase_o(issue_phase[q])
    );

    assign issue[q] = issued && (issued_queue == queue_idx_t'(q));
  end

  // the other queues stay disabled and empty
  for (genvar q = NumLive; q < NumQueues; q++) begin : gen_idle
    assign eligible[q]   = 1'b0;
    assign abort_work[q] = 1'b0;
    assign aborting[q]   = 1'b0;
    assign weight[q]     = WeightW'(1);
    assign head_slot[q]  = '0;
    assign head_seq[q]   = '0;
  end

  always_comb begin
    for (int s = 0; s < NumErr; s++) begin
      err[s]      = '0;
      err[s].code = err_code_i;
    end
  end

  irz_cmd_seq #(
      .NumErrSources(NumErr)
  ) u_seq (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .eligible_i     (eligible),
      .abort_work_i   (abort_work),
      .aborting_i     (aborting),
      .weight_i       (weight),
      .head_slot_i    (head_slot),
      .head_seq_i     (head_seq),
      .reserve_o      (reserve),
      .take_o         (take),
      .holder_o       (holder),
      .running_o      (running),
      .ram_req_o      (ram_req),
      .ram_addr_o     (ram_addr),
      .ram_grant_i    (ram_grant_i),
      .ram_rdata_i    (ram_rdata_i),
      .check_start_o  (check_start),
      .check_desc_o   (check_desc),
      .check_done_i   (check_done_i),
      .check_bad_i    (check_bad_i),
      .check_region_i ('0),
      .check_mb_i     ('0),
      .check_kb_i     ('0),
      .check_nb_i     ('0),
      .cmd_start_o    (cmd_start),
      .cmd_o          (cmd),
      .kill_o         (kill),
      .units_idle_i   (units_idle_i),
      .err_valid_i    (err_valid_i),
      .err_i          (err),
      .flag_invalid_i (1'b0),
      .flag_overflow_i(1'b0),
      .count_i        ('0),
      .result_i       ('0),
      .cap_overflow_i (cap_overflow_i),
      .done_valid_o   (done_valid),
      .done_o         (done),
      .issued_i       (issued),
      .busy_o         (busy),
      .busy_queue_o   (busy_queue),
      .busy_opcode_o  (busy_opcode)
  );

  always_comb begin
    done_base  = '0;
    done_slot  = '0;
    done_phase = 1'b0;
    for (int q = 0; q < NumLive; q++) begin
      if (done.queue_id == queue_idx_t'(q)) begin
        done_base  = cpl_base[q];
        done_slot  = issue_slot[q];
        done_phase = issue_phase[q];
      end
    end
  end

  irz_cmd_record u_record (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .done_valid_i  (done_valid),
      .done_i        (done),
      .cpl_base_i    (done_base),
      .issue_slot_i  (done_slot),
      .issue_phase_i (done_phase),
      .rec_valid_o   (rec_valid),
      .rec_ready_i   (rec_ready_i),
      .rec_o         (rec),
      .issued_o      (issued),
      .issued_queue_o(issued_queue),
      .issued_halt_o (issued_halt),
      .rec_done_i    (rec_done_i),
      .rec_err_i     (rec_err_i),
      .ack_o         (ack),
      .irq_set_o     (irq_set),
      .err_set_o     (err_set),
      .err_code_o    (err_code),
      .err_queue_o   (err_queue),
      .err_addr_o    (err_addr)
  );

  irz_cmd_ring_sva #(
      .NumChecked(NumLive),
      .SeqW      (SeqW)
  ) u_check (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .access_i      (access_i),
      .write_i       (write_i),
      .offset_i      (offset_i),
      .wdata_i       (wdata_i),
      .refuse_i      (refuse),
      .rdata_i       (rdata),
      .reserve_i     (reserve[NumLive-1:0]),
      .take_i        (take[NumLive-1:0]),
      .issued_i      (issued),
      .issued_queue_i(issued_queue),
      .rec_i         (rec),
      .ack_i         (ack[NumLive-1:0])
  );

  // environment: register accesses at least 4 cycles apart as the apb sequence makes them, the
  // check answers once per start, b responses follow issued records
  logic             first_q = 1'b1;
  logic [      1:0] quiet_q;
  logic             check_busy_q;
  logic [      3:0] b_owed_q;

  always_ff @(posedge clk_i) begin
    first_q <= 1'b0;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      quiet_q      <= '0;
      check_busy_q <= 1'b0;
      b_owed_q     <= '0;
    end else begin
      if (access_i != '0) begin
        quiet_q <= '0;
      end else if (quiet_q != 2'd3) begin
        quiet_q <= quiet_q + 1'b1;
      end
      if (check_start) begin
        check_busy_q <= 1'b1;
      end else if (check_done_i) begin
        check_busy_q <= 1'b0;
      end
      b_owed_q <= b_owed_q + 4'(issued) - 4'(rec_done_i);
    end
  end

  always_comb begin
    if (first_q) begin
      assume (!rst_ni);
    end
    assume ((access_i & (access_i - 1'b1)) == '0);
    if (access_i != '0) begin
      assume (quiet_q == 2'd3);
    end
    if (check_done_i) begin
      assume (check_busy_q && !check_start);
    end
    if (rec_done_i) begin
      assume (b_owed_q != '0);
    end
    if ((access_i != '0) && write_i && (offset_i == irz_pkg::QRegCplSize)) begin
      assume (wdata_i <= 32'(MaxSize));
    end
  end

  // lemmas tying the checker's counts to the state of the units, so that k-induction closes
  localparam int unsigned SizeW = CplSizeW + 1;

  logic [3:0] fifo_count;
  logic [2:0] fifo_read;
  logic [2:0] fifo_write;
  logic       any_claimed;

  assign fifo_count = u_record.u_ack_fifo.count_q;
  assign fifo_read  = u_record.u_ack_fifo.read_ptr_q;
  assign fifo_write = u_record.u_ack_fifo.write_ptr_q;
  assign any_claimed = u_check.claimed != '0;

  always_comb begin
    if (rst_ni && !first_q) begin
      assert (fifo_count <= 4'd8);
      assert (fifo_write == fifo_read + fifo_count[2:0]);
      assert (b_owed_q == fifo_count);
      assert (any_claimed == u_seq.holder_valid_q);
      assert ((u_seq.state_q == SeqIdle) == !u_seq.holder_valid_q);
      assert (!u_seq.holder_abort_q || u_seq.holder_valid_q);
      assert (u_seq.holder_q < queue_idx_t'(NumLive) || !u_seq.holder_valid_q);
      assert ((u_check.held != '0) == (u_seq.holder_valid_q && u_seq.taken_q));
      assert ((u_seq.state_q == SeqFetch) == (u_seq.holder_valid_q && !u_seq.taken_q));
      assert (u_seq.state_q <= SeqRecord);
      assert (check_busy_q == ((u_seq.state_q == SeqCheck) && !check_start));
      assert (!u_record.pending_q || (u_seq.state_q == SeqRecord));
      assert (!u_record.valid_q || (u_seq.state_q == SeqRecord));
      assert (!(u_record.pending_q && u_record.valid_q));
      if (u_seq.state_q == SeqRecord) begin
        assert (u_seq.build_q || u_record.pending_q || u_record.valid_q);
      end
      assert (!u_seq.build_q || (u_seq.state_q == SeqRecord));
      assert (!(u_seq.build_q && (u_record.pending_q || u_record.valid_q)));
      if (u_record.pending_q || u_record.valid_q) begin
        assert (u_record.done_q.queue_id == u_seq.holder_q);
      end
      assert (!check_start || (u_seq.state_q == SeqCheck));
      if (u_seq.rd_valid_q) begin
        assert ((u_seq.state_q == SeqFetch) && (3'(u_seq.rd_row_q) + 1'b1 == u_seq.req_row_q));
      end
      if (u_seq.state_q == SeqFetch) begin
        assert (u_seq.rows_q == (u_seq.holder_abort_q ? 3'd1 : 3'(RowsPerDesc)));
        assert (u_seq.req_row_q <= u_seq.rows_q);
        assert (u_seq.rd_valid_q || (u_seq.req_row_q != u_seq.rows_q) || (u_seq.rows_q == '0));
      end
      for (int e = 0; e < 8; e++) begin
        if (4'(e) < fifo_count) begin
          assert (u_record.u_ack_fifo.storage_q[3'(fifo_read + 3'(e))].queue_id < queue_idx_t'(NumLive));
        end
      end
    end
  end

  for (genvar q = 0; q < NumLive; q++) begin : gen_lemma
    logic [SlotPtrW-1:0]  pending;
    logic [3:0]           fifo_mine;
    logic [SizeW-1:0]     used;
    logic [SizeW-1:0]     acked_slot;
    logic                 mine;

    assign pending = gen_live[q].u_queue.tail_q - gen_live[q].u_queue.head_q;
    assign mine = u_seq.holder_valid_q && (u_seq.holder_q == queue_idx_t'(q));
    assign used = (gen_live[q].u_queue.cpl_write_q >= gen_live[q].u_queue.cpl_read_q) ?
        SizeW'(gen_live[q].u_queue.cpl_write_q - gen_live[q].u_queue.cpl_read_q) :
        SizeW'(gen_live[q].u_queue.cpl_write_q) + SizeW'(gen_live[q].u_queue.cpl_size_q) -
        SizeW'(gen_live[q].u_queue.cpl_read_q);
    assign acked_slot = SizeW'(gen_live[q].u_queue.cpl_write_q) + SizeW'(u_check.gen_queue[q].unacked_q);

    always_comb begin
      fifo_mine = '0;
      for (int e = 0; e < 8; e++) begin
        if ((4'(e) < fifo_count) &&
            (u_record.u_ack_fifo.storage_q[3'(fifo_read + 3'(e))].queue_id == queue_idx_t'(q))) begin
          fifo_mine = fifo_mine + 1'b1;
        end
      end
    end

    always_comb begin
      if (rst_ni && !first_q) begin
        assert (pending <= SlotPtrW'(RingSlots));
        assert (gen_live[q].u_queue.cpl_size_q <= CplSizeW'(MaxSize));
        assert (u_check.gen_queue[q].tracked_q);
        assert (gen_live[q].u_queue.seq_q[SeqW-1:0] == u_check.gen_queue[q].commits_q);
        assert (SeqW'(pending) == u_check.gen_queue[q].expect_pending);
        assert (u_check.gen_queue[q].claimed_q == mine);
        assert (u_check.gen_queue[q].held_q == (mine && u_seq.taken_q));
        assert (fifo_mine == u_check.gen_queue[q].unacked_q);
        assert (gen_live[q].u_queue.inflight_q ==
                5'(u_check.gen_queue[q].claimed_q) + 5'(u_check.gen_queue[q].unacked_q));
        assert (gen_live[q].u_queue.cpl_base_q == u_check.gen_queue[q].base_q);
        assert (gen_live[q].u_queue.cpl_size_q == u_check.gen_queue[q].size_q);
        assert (gen_live[q].u_queue.issue_slot_q == u_check.gen_queue[q].slot_q);
        assert (gen_live[q].u_queue.issue_phase_q == u_check.gen_queue[q].phase_q);
        assert (gen_live[q].u_queue.cpl_read_q == u_check.gen_queue[q].read_q);
        if (gen_live[q].u_queue.cpl_size_q < 17'd2) begin
          assert (gen_live[q].u_queue.inflight_q == '0);
          assert (!gen_live[q].u_queue.ring_free_q || (quiet_q == '0));
          assert (u_check.gen_queue[q].slot_q == '0);
          assert (gen_live[q].u_queue.cpl_write_q == '0);
        end else begin
          assert (17'(gen_live[q].u_queue.cpl_write_q) < gen_live[q].u_queue.cpl_size_q);
          assert (17'(gen_live[q].u_queue.cpl_read_q) < gen_live[q].u_queue.cpl_size_q);
          assert (17'(u_check.gen_queue[q].slot_q) < gen_live[q].u_queue.cpl_size_q);
          assert (SizeW'(u_check.gen_queue[q].slot_q) ==
                  ((acked_slot >= SizeW'(gen_live[q].u_queue.cpl_size_q)) ?
                   acked_slot - SizeW'(gen_live[q].u_queue.cpl_size_q) : acked_slot));
          assert (used + SizeW'(gen_live[q].u_queue.inflight_q) < SizeW'(gen_live[q].u_queue.cpl_size_q));
          assert (u_check.gen_queue[q].filled_q == used + SizeW'(u_check.gen_queue[q].unacked_q));
        end
        if (gen_live[q].u_queue.ring_free_q && (u_seq.state_q == SeqIdle) && (quiet_q != '0)) begin
          assert (used + SizeW'(gen_live[q].u_queue.inflight_q) + 1'b1 <
                  SizeW'(gen_live[q].u_queue.cpl_size_q));
        end
        if (mine && u_seq.taken_q) begin
          assert (u_seq.seq_q[SeqW-1:0] == u_check.gen_queue[q].records_q);
        end
        if (mine && !u_seq.taken_q) begin
          assert (pending != '0);
        end
        if (mine && (u_record.pending_q || u_record.valid_q)) begin
          assert (u_record.done_q.seq[SeqW-1:0] == u_check.gen_queue[q].records_q);
          assert (u_record.phase_q == u_check.gen_queue[q].phase_q);
        end
        if (mine && u_record.pending_q) begin
          assert (u_record.base_q == {u_check.gen_queue[q].base_q, CplBaseLsb'(0)});
          assert (u_record.offset_q ==
                  (irz_pkg::axi_addr_t'(u_check.gen_queue[q].slot_q) << CplBaseLsb));
        end
        if (mine && u_record.valid_q) begin
          assert (u_record.rec_addr_q == u_check.gen_queue[q].expect_addr);
        end
      end
    end
  end

endmodule
