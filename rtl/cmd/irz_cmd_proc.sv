module irz_cmd_proc
  import irz_cmd_pkg::*;
#(
    parameter irz_pkg::irz_cfg_t Cfg = irz_pkg::IrzDefaultCfg,
    parameter type apb_req_t = irz_pkg::apb_req_t,
    parameter type apb_rsp_t = irz_pkg::apb_rsp_t,
    parameter int unsigned NumErrSources = 4,
    parameter logic [7:0] OpcodeMask = 8'b1111_1110
) (
    input  logic                                      clk_i,
    input  logic                                      rst_ni,
    input  apb_req_t                                  apb_req_i,
    output apb_rsp_t                                  apb_rsp_o,
    output logic                                      irq_o,
    output logic                                      cmd_start_o,
    output irz_pkg::irz_cmd_t                         cmd_o,
    output logic                                      kill_o,
    input  logic                                      units_idle_i,
    input  logic                  [NumErrSources-1:0] err_valid_i,
    input  irz_pkg::irz_err_t                         err_i          [NumErrSources],
    input  logic                                      flag_invalid_i,
    input  logic                                      flag_overflow_i,
    input  logic                  [             63:0] count_i,
    input  logic                  [             63:0] result_i,
    input  logic                                      cap_overflow_i,
    input  logic                  [              2:0] perf_busy_i,
    output logic                                      rec_valid_o,
    input  logic                                      rec_ready_i,
    output irz_pkg::irz_rec_req_t                     rec_o,
    input  logic                                      rec_done_i,
    input  logic                                      rec_err_i
);

  if (Cfg.NumQueues != NumQueues || Cfg.RingSlots != RingSlots) begin : gen_cfg_check
    $error("irz_cmd_proc: the register map fixes 16 queues of 8 slots");
  end

  logic rst_n;

  // reset stage
  irz_rst_stage u_rst_stage (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .rst_no(rst_n)
  );

  // unit status, registered at the boundary
  logic                                  status_idle_q;
  logic              [NumErrSources-1:0] status_err_valid_q;
  irz_pkg::irz_err_t                     status_err_q       [NumErrSources];
  logic                                  status_invalid_q;
  logic                                  status_overflow_q;
  logic              [             63:0] status_count_q;
  logic              [             63:0] status_result_q;
  logic                                  status_cap_q;
  logic              [              2:0] status_busy_q;

  always_ff @(posedge clk_i or negedge rst_n) begin
    if (!rst_n) begin
      status_idle_q      <= 1'b1;
      status_err_valid_q <= '0;
      status_invalid_q   <= 1'b0;
      status_overflow_q  <= 1'b0;
      status_cap_q       <= 1'b0;
      status_busy_q      <= '0;
    end else begin
      status_idle_q      <= units_idle_i;
      status_err_valid_q <= err_valid_i;
      status_invalid_q   <= flag_invalid_i;
      status_overflow_q  <= flag_overflow_i;
      status_cap_q       <= cap_overflow_i;
      status_busy_q      <= perf_busy_i;
    end
  end

  always_ff @(posedge clk_i) begin
    status_err_q    <= err_i;
    status_count_q  <= count_i;
    status_result_q <= result_i;
  end

  // register access
  logic                 [          NumQueues-1:0]               queue_access;
  logic                                                         queue_write;
  logic                 [                    7:0]               queue_offset;
  logic                 [                   31:0]               queue_wdata;
  logic                 [          NumQueues-1:0]               queue_refuse;
  logic                 [          NumQueues-1:0][        31:0] queue_rdata;
  logic                 [          NumQueues-1:0][   SlotW-1:0] queue_tail;

  // queue state
  logic                 [          NumQueues-1:0]               eligible;
  logic                 [          NumQueues-1:0]               abort_work;
  logic                 [          NumQueues-1:0]               aborting;
  logic                 [          NumQueues-1:0][ WeightW-1:0] weight;
  logic                 [          NumQueues-1:0][   SlotW-1:0] head_slot;
  logic                 [          NumQueues-1:0][        31:0] head_seq;
  irz_pkg::axi_addr_t                                           cpl_base      [NumQueues];
  logic                 [          NumQueues-1:0][CplSlotW-1:0] issue_slot;
  logic                 [          NumQueues-1:0]               issue_phase;

  // dispatch events
  logic                 [          NumQueues-1:0]               reserve;
  logic                 [          NumQueues-1:0]               take;
  logic                 [          NumQueues-1:0]               holder;
  logic                 [          NumQueues-1:0]               running;
  logic                 [          NumQueues-1:0]               issue;
  logic                 [          NumQueues-1:0]               ack;
  logic                                                         issued;
  queue_idx_t                                                   issued_queue;
  logic                                                         issued_halt;

  // descriptor ram
  logic                                                         apb_ram_req;
  logic                                                         apb_ram_we;
  logic                 [           RamAddrW-1:0]               apb_ram_addr;
  logic                 [               RowW-1:0]               apb_ram_wdata;
  logic                                                         seq_ram_req;
  logic                 [           RamAddrW-1:0]               seq_ram_addr;
  logic                                                         ram_req;
  logic                                                         ram_we;
  logic                 [           RamAddrW-1:0]               ram_addr;
  logic                 [               RowW-1:0]               ram_rdata;

  // check
  logic                                                         check_start;
  irz_pkg::irz_desc_t                                           check_desc;
  logic                                                         check_done;
  logic                                                         check_bad;
  irz_pkg::irz_region_t [irz_pkg::NumRegions-1:0]               check_region;
  logic                 [   irz_pkg::BlkDimW-1:0]               check_mb;
  logic                 [   irz_pkg::BlkDimW-1:0]               check_kb;
  logic                 [   irz_pkg::BlkDimW-1:0]               check_nb;

  // records and status
  logic                                                         done_valid;
  irz_cmd_done_t                                                done;
  logic                                                         busy;
  queue_idx_t                                                   busy_queue;
  logic                 [                    7:0]               busy_opcode;
  logic                 [               IrqW-1:0]               irq_set;
  logic                                                         err_set;
  irz_pkg::irz_status_e                                         err_code;
  queue_idx_t                                                   err_queue;
  irz_pkg::axi_addr_t                                           err_addr;

  // performance counts of the running or last command
  logic                                                         busy_q;
  logic                 [                   63:0]               perf_cycles_q;
  logic                 [                   63:0]               perf_busy_q;

  always_ff @(posedge clk_i or negedge rst_n) begin
    if (!rst_n) begin
      busy_q        <= 1'b0;
      perf_cycles_q <= '0;
      perf_busy_q   <= '0;
    end else begin
      busy_q <= busy;
      if (busy && !busy_q) begin
        perf_cycles_q <= 64'd1;
        perf_busy_q   <= 64'(status_busy_q);
      end else if (busy) begin
        perf_cycles_q <= perf_cycles_q + 64'd1;
        perf_busy_q   <= perf_busy_q + 64'(status_busy_q);
      end
    end
  end

  irz_cmd_apb #(
      .Cfg      (Cfg),
      .apb_req_t(apb_req_t),
      .apb_rsp_t(apb_rsp_t)
  ) u_apb (
      .clk_i         (clk_i),
      .rst_ni        (rst_n),
      .apb_req_i     (apb_req_i),
      .apb_rsp_o     (apb_rsp_o),
      .queue_access_o(queue_access),
      .queue_write_o (queue_write),
      .queue_offset_o(queue_offset),
      .queue_wdata_o (queue_wdata),
      .queue_refuse_i(queue_refuse),
      .queue_rdata_i (queue_rdata),
      .queue_tail_i  (queue_tail),
      .ram_req_o     (apb_ram_req),
      .ram_we_o      (apb_ram_we),
      .ram_addr_o    (apb_ram_addr),
      .ram_wdata_o   (apb_ram_wdata),
      .ram_rdata_i   (ram_rdata),
      .busy_i        (busy),
      .busy_queue_i  (busy_queue),
      .busy_opcode_i (busy_opcode),
      .irq_set_i     (irq_set),
      .err_set_i     (err_set),
      .err_code_i    (err_code),
      .err_queue_i   (err_queue),
      .err_addr_i    (err_addr),
      .perf_cycles_i (perf_cycles_q),
      .perf_busy_i   (perf_busy_q),
      .irq_o         (irq_o)
  );

  for (genvar q = 0; q < NumQueues; q++) begin : gen_queue
    irz_cmd_queue u_queue (
        .clk_i        (clk_i),
        .rst_ni       (rst_n),
        .access_i     (queue_access[q]),
        .write_i      (queue_write),
        .offset_i     (queue_offset),
        .wdata_i      (queue_wdata),
        .refuse_o     (queue_refuse[q]),
        .rdata_o      (queue_rdata[q]),
        .tail_slot_o  (queue_tail[q]),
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

  // descriptor rings, apb first
  assign ram_req  = apb_ram_req || seq_ram_req;
  assign ram_we   = apb_ram_req && apb_ram_we;
  assign ram_addr = apb_ram_req ? apb_ram_addr : seq_ram_addr;

  irz_ram_sp #(
      .Width(RowW),
      .Depth(RamDepth)
  ) u_ring_ram (
      .clk_i  (clk_i),
      .req_i  (ram_req),
      .we_i   (ram_we),
      .addr_i (ram_addr),
      .wdata_i(apb_ram_wdata),
      .rdata_o(ram_rdata)
  );

  irz_cmd_seq #(
      .NumErrSources(NumErrSources)
  ) u_seq (
      .clk_i          (clk_i),
      .rst_ni         (rst_n),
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
      .ram_req_o      (seq_ram_req),
      .ram_addr_o     (seq_ram_addr),
      .ram_grant_i    (!apb_ram_req),
      .ram_rdata_i    (ram_rdata),
      .check_start_o  (check_start),
      .check_desc_o   (check_desc),
      .check_done_i   (check_done),
      .check_bad_i    (check_bad),
      .check_region_i (check_region),
      .check_mb_i     (check_mb),
      .check_kb_i     (check_kb),
      .check_nb_i     (check_nb),
      .cmd_start_o    (cmd_start_o),
      .cmd_o          (cmd_o),
      .kill_o         (kill_o),
      .units_idle_i   (status_idle_q),
      .err_valid_i    (status_err_valid_q),
      .err_i          (status_err_q),
      .flag_invalid_i (status_invalid_q),
      .flag_overflow_i(status_overflow_q),
      .count_i        (status_count_q),
      .result_i       (status_result_q),
      .cap_overflow_i (status_cap_q),
      .done_valid_o   (done_valid),
      .done_o         (done),
      .issued_i       (issued),
      .busy_o         (busy),
      .busy_queue_o   (busy_queue),
      .busy_opcode_o  (busy_opcode)
  );

  irz_cmd_check #(
      .OpcodeMask(OpcodeMask)
  ) u_check (
      .clk_i   (clk_i),
      .rst_ni  (rst_n),
      .start_i (check_start),
      .desc_i  (check_desc),
      .done_o  (check_done),
      .bad_o   (check_bad),
      .region_o(check_region),
      .mb_o    (check_mb),
      .kb_o    (check_kb),
      .nb_o    (check_nb)
  );

  irz_cmd_record u_record (
      .clk_i         (clk_i),
      .rst_ni        (rst_n),
      .done_valid_i  (done_valid),
      .done_i        (done),
      .cpl_base_i    (cpl_base[done.queue_id]),
      .issue_slot_i  (issue_slot[done.queue_id]),
      .issue_phase_i (issue_phase[done.queue_id]),
      .rec_valid_o   (rec_valid_o),
      .rec_ready_i   (rec_ready_i),
      .rec_o         (rec_o),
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

`ifndef SYNTHESIS
  property p_ram_one_owner;
    @(posedge clk_i) disable iff (!rst_n) apb_ram_we |-> apb_ram_req;
  endproperty
  assert property (p_ram_one_owner);

  property p_start_one_cycle;
    @(posedge clk_i) disable iff (!rst_n) cmd_start_o |=> !cmd_start_o;
  endproperty
  assert property (p_start_one_cycle);

  property p_no_start_while_killing;
    @(posedge clk_i) disable iff (!rst_n) cmd_start_o |-> !kill_o;
  endproperty
  assert property (p_no_start_while_killing);

  property p_no_record_while_killing;
    @(posedge clk_i) disable iff (!rst_n) rec_valid_o |-> !kill_o;
  endproperty
  assert property (p_no_record_while_killing);

  property p_outputs_quiet_in_reset;
    @(posedge clk_i) !rst_n |-> !cmd_start_o && !kill_o && !rec_valid_o && !apb_rsp_o.pready && !irq_o;
  endproperty
  assert property (p_outputs_quiet_in_reset);
`endif

endmodule
