module irz_cmd_record
  import irz_cmd_pkg::*;
(
    input  logic                                  clk_i,
    input  logic                                  rst_ni,
    input  logic                                  done_valid_i,
    input  irz_cmd_done_t                         done_i,
    input  irz_pkg::axi_addr_t                    cpl_base_i,
    input  logic                  [ CplSlotW-1:0] issue_slot_i,
    input  logic                                  issue_phase_i,
    output logic                                  rec_valid_o,
    input  logic                                  rec_ready_i,
    output irz_pkg::irz_rec_req_t                 rec_o,
    output logic                                  issued_o,
    output queue_idx_t                            issued_queue_o,
    output logic                                  issued_halt_o,
    input  logic                                  rec_done_i,
    input  logic                                  rec_err_i,
    output logic                  [NumQueues-1:0] ack_o,
    output logic                  [     IrqW-1:0] irq_set_o,
    output logic                                  err_set_o,
    output irz_pkg::irz_status_e                  err_code_o,
    output queue_idx_t                            err_queue_o,
    output irz_pkg::axi_addr_t                    err_addr_o
);

  localparam int unsigned RecordShift = $clog2(irz_pkg::RecordBytes);
  localparam int unsigned AckCountW = $clog2(RecDepth + 1);

  logic                                    pending_q;
  logic                                    valid_q;
  irz_cmd_done_t                           done_q;
  irz_pkg::axi_addr_t                      base_q;
  irz_pkg::axi_addr_t                      offset_q;
  logic                                    phase_q;
  irz_pkg::axi_addr_t                      rec_addr_q;
  irz_pkg::irz_record_t                    record;

  logic                                    fifo_ready;
  logic                                    ack_valid;
  irz_cmd_ack_t                            ack_entry;
  irz_cmd_ack_t                            ack_head;
  logic                 [   AckCountW-1:0] ack_count;
  logic                                    command_error;
  logic                 [$clog2(IrqW)-1:0] ack_bit;

  // build: ring slot, then address
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pending_q <= 1'b0;
      valid_q   <= 1'b0;
    end else begin
      pending_q <= done_valid_i;
      if (pending_q) begin
        valid_q <= 1'b1;
      end else if (issued_o) begin
        valid_q <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (done_valid_i) begin
      done_q   <= done_i;
      base_q   <= cpl_base_i;
      offset_q <= irz_pkg::axi_addr_t'(issue_slot_i) << RecordShift;
      phase_q  <= issue_phase_i;
    end
    if (pending_q) begin
      rec_addr_q <= base_q + offset_q;
    end
  end

  always_comb begin
    record          = '0;
    record.seq      = done_q.seq;
    record.tag      = done_q.tag;
    record.status   = done_q.status;
    record.opcode   = done_q.opcode;
    record.invalid  = done_q.invalid;
    record.overflow = done_q.overflow;
    record.phase    = phase_q;
    record.count    = done_q.count;
    record.result   = done_q.result;
    record.err_addr = done_q.err_addr;
  end

  // the record is offered only with room to track its b response
  assign rec_valid_o = valid_q && fifo_ready;
  assign rec_o.addr = rec_addr_q;
  assign rec_o.data = record;

  assign issued_o = rec_valid_o && rec_ready_i;
  assign issued_queue_o = done_q.queue_id;
  assign issued_halt_o  = (done_q.status != irz_pkg::StatusOk) &&
                          (done_q.status != irz_pkg::StatusAborted);

  // issued records in b response order
  assign ack_entry.queue_id = done_q.queue_id;
  assign ack_entry.irq = done_q.irq;
  assign ack_entry.status = done_q.status;
  assign ack_entry.err_addr = done_q.err_addr;
  assign ack_entry.rec_addr = rec_addr_q;

  irz_fifo #(
      .T    (irz_cmd_ack_t),
      .Depth(RecDepth)
  ) u_ack_fifo (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (1'b0),
      .in_valid_i (issued_o),
      .in_ready_o (fifo_ready),
      .in_data_i  (ack_entry),
      .out_valid_o(ack_valid),
      .out_ready_i(rec_done_i),
      .out_data_o (ack_head),
      .count_o    (ack_count)
  );

  // b response of a record
  assign command_error = is_error_status(ack_head.status);
  assign ack_bit = {1'b0, ack_head.queue_id};

  always_comb begin
    ack_o = '0;
    irq_set_o = '0;
    if (rec_done_i) begin
      ack_o[ack_head.queue_id] = 1'b1;
      irq_set_o[ack_bit] = !rec_err_i && (ack_head.irq || (ack_head.status != irz_pkg::StatusOk));
      irq_set_o[irz_pkg::IrqErrorBit] = command_error || rec_err_i;
    end
  end

  assign err_set_o   = rec_done_i && (command_error || rec_err_i);
  assign err_code_o  = command_error ? ack_head.status : irz_pkg::StatusRecordError;
  assign err_queue_o = ack_head.queue_id;
  assign err_addr_o  = command_error ? ack_head.err_addr : ack_head.rec_addr;

`ifndef SYNTHESIS
  property p_rec_hold;
    @(posedge clk_i) disable iff (!rst_ni) rec_valid_o && !rec_ready_i |=> rec_valid_o && $stable(
        rec_o
    );
  endproperty
  assert property (p_rec_hold);

  property p_b_for_issued_record;
    @(posedge clk_i) disable iff (!rst_ni) rec_done_i |-> ack_valid;
  endproperty
  assert property (p_b_for_issued_record);

  property p_one_record_at_a_time;
    @(posedge clk_i) disable iff (!rst_ni) done_valid_i |-> !valid_q && !pending_q;
  endproperty
  assert property (p_one_record_at_a_time);

  property p_record_aligned;
    @(posedge clk_i) disable iff (!rst_ni) rec_valid_o |-> rec_o.addr[RecordShift-1:0] == '0;
  endproperty
  assert property (p_record_aligned);

  property p_ack_count_bound;
    @(posedge clk_i) disable iff (!rst_ni) ack_count <= AckCountW'(RecDepth);
  endproperty
  assert property (p_ack_count_bound);
`endif

endmodule
