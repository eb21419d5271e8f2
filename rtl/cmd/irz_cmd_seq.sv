module irz_cmd_seq
  import irz_cmd_pkg::*;
#(
    parameter int unsigned NumErrSources = 4
) (
    input logic clk_i,
    input logic rst_ni,
    input logic [NumQueues-1:0] eligible_i,
    input logic [NumQueues-1:0] abort_work_i,
    input logic [NumQueues-1:0] aborting_i,
    input logic [NumQueues-1:0][WeightW-1:0] weight_i,
    input logic [NumQueues-1:0][SlotW-1:0] head_slot_i,
    input logic [NumQueues-1:0][31:0] head_seq_i,
    output logic [NumQueues-1:0] reserve_o,
    output logic [NumQueues-1:0] take_o,
    output logic [NumQueues-1:0] holder_o,
    output logic [NumQueues-1:0] running_o,
    output logic ram_req_o,
    output logic [RamAddrW-1:0] ram_addr_o,
    input logic ram_grant_i,
    input logic [RowW-1:0] ram_rdata_i,
    output logic check_start_o,
    output irz_pkg::irz_desc_t check_desc_o,
    input logic check_done_i,
    input logic check_bad_i,
    input irz_pkg::irz_region_t [irz_pkg::NumRegions-1:0] check_region_i,
    input logic [irz_pkg::BlkDimW-1:0] check_mb_i,
    input logic [irz_pkg::BlkDimW-1:0] check_kb_i,
    input logic [irz_pkg::BlkDimW-1:0] check_nb_i,
    output logic cmd_start_o,
    output irz_pkg::irz_cmd_t cmd_o,
    output logic kill_o,
    input logic units_idle_i,
    input logic [NumErrSources-1:0] err_valid_i,
    input irz_pkg::irz_err_t err_i[NumErrSources],
    input logic flag_invalid_i,
    input logic flag_overflow_i,
    input logic [63:0] count_i,
    input logic [63:0] result_i,
    input logic cap_overflow_i,
    output logic done_valid_o,
    output irz_cmd_done_t done_o,
    input logic issued_i,
    output logic busy_o,
    output queue_idx_t busy_queue_o,
    output logic [7:0] busy_opcode_o
);

  localparam int unsigned RowCountW = RowIdxW + 1;
  localparam int unsigned SettleW = $clog2(StartSettle + 1);
  localparam logic [RowCountW-1:0] DispatchRows = RowCountW'(RowsPerDesc);
  localparam logic [RowCountW-1:0] AbortRows = RowCountW'(1);

  seq_state_e                                     state_q;
  logic                                           holder_valid_q;
  logic                                           holder_abort_q;
  logic                                           taken_q;
  queue_idx_t                                     holder_q;
  logic                 [          RowCountW-1:0] rows_q;
  logic                 [          RowCountW-1:0] req_row_q;
  logic                                           rd_valid_q;
  logic                 [            RowIdxW-1:0] rd_row_q;
  irz_pkg::irz_desc_t                             desc_q;
  irz_pkg::irz_desc_t                             cmd_desc;
  logic                 [                   31:0] seq_q;
  logic                                           cmd_start_q;
  logic                                           check_start_q;
  logic                                           kill_q;
  logic                                           build_q;
  logic                 [            SettleW-1:0] age_q;
  logic                 [irz_pkg::NumRegions-1:0] region_valid_q;
  irz_pkg::axi_addr_t                             region_base_q   [irz_pkg::NumRegions];
  irz_pkg::axi_addr_t                             region_limit_q  [irz_pkg::NumRegions];
  logic                 [   irz_pkg::BlkDimW-1:0] mb_q;
  logic                 [   irz_pkg::BlkDimW-1:0] kb_q;
  logic                 [   irz_pkg::BlkDimW-1:0] nb_q;
  irz_pkg::irz_status_e                           status_q;
  irz_pkg::axi_addr_t                             err_addr_q;
  logic                                           invalid_q;
  logic                                           overflow_q;
  logic                 [                   63:0] count_q;
  logic                 [                   63:0] result_q;

  logic                                           grant_valid;
  queue_idx_t                                     grant_idx;
  logic                                           abort_any;
  queue_idx_t                                     abort_idx;
  logic                                           start_abort;
  logic                                           start_dispatch;
  logic                                           fetch_done;
  logic                                           settled;
  logic                                           err_any;
  irz_pkg::irz_err_t                              err_first;
  logic                                           holder_aborting;

  // weighted round robin over eligible queues
  irz_wrr_arb #(
      .N      (NumQueues),
      .WeightW(WeightW)
  ) u_arb (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .req_i        (eligible_i),
      .weight_i     (weight_i),
      .grant_valid_o(grant_valid),
      .grant_idx_o  (grant_idx),
      .advance_i    (start_dispatch)
  );

  // aborted descriptors go first, lowest queue first
  always_comb begin
    abort_idx = '0;
    for (int q = NumQueues - 1; q >= 0; q--) begin
      if (abort_work_i[q]) begin
        abort_idx = queue_idx_t'(q);
      end
    end
  end

  assign abort_any = |abort_work_i;
  assign start_abort = (state_q == SeqIdle) && abort_any;
  assign start_dispatch = (state_q == SeqIdle) && !abort_any && grant_valid;

  // first error event, lowest source wins a tie
  always_comb begin
    err_first = err_i[0];
    for (int s = NumErrSources - 1; s >= 0; s--) begin
      if (err_valid_i[s]) begin
        err_first = err_i[s];
      end
    end
  end

  assign err_any = |err_valid_i;
  assign holder_aborting = aborting_i[holder_q];
  assign settled = (age_q == SettleW'(StartSettle));

  // descriptor fetch, the apb port has priority on the ram
  assign ram_req_o = (state_q == SeqFetch) && (req_row_q != rows_q);
  assign ram_addr_o = {holder_q, head_slot_i[holder_q], req_row_q[RowIdxW-1:0]};
  assign fetch_done = rd_valid_q && (RowCountW'(rd_row_q) + 1'b1 == rows_q);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      req_row_q  <= '0;
      rd_valid_q <= 1'b0;
      rd_row_q   <= '0;
    end else begin
      rd_valid_q <= ram_req_o && ram_grant_i;
      if (ram_req_o && ram_grant_i) begin
        rd_row_q  <= req_row_q[RowIdxW-1:0];
        req_row_q <= req_row_q + 1'b1;
      end else if (state_q == SeqIdle) begin
        req_row_q <= '0;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (rd_valid_q) begin
      desc_q[rd_row_q*RowW+:RowW] <= ram_rdata_i;
    end
  end

  // sequence
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q        <= SeqIdle;
      holder_valid_q <= 1'b0;
      holder_abort_q <= 1'b0;
      holder_q       <= '0;
      taken_q        <= 1'b0;
      rows_q         <= '0;
      seq_q          <= '0;
      cmd_start_q    <= 1'b0;
      check_start_q  <= 1'b0;
      kill_q         <= 1'b0;
      build_q        <= 1'b0;
      age_q          <= '0;
      status_q       <= irz_pkg::StatusOk;
      err_addr_q     <= '0;
      invalid_q      <= 1'b0;
      overflow_q     <= 1'b0;
      count_q        <= '0;
      result_q       <= '0;
    end else begin
      cmd_start_q   <= 1'b0;
      check_start_q <= 1'b0;
      build_q       <= 1'b0;
      if (!settled) begin
        age_q <= age_q + 1'b1;
      end

      case (state_q)
        SeqIdle: begin
          if (start_abort || start_dispatch) begin
            state_q        <= SeqFetch;
            holder_valid_q <= 1'b1;
            holder_abort_q <= start_abort;
            holder_q       <= start_abort ? abort_idx : grant_idx;
            taken_q        <= 1'b0;
            rows_q         <= start_abort ? AbortRows : DispatchRows;
            status_q       <= irz_pkg::StatusOk;
            err_addr_q     <= '0;
            invalid_q      <= 1'b0;
            overflow_q     <= 1'b0;
            count_q        <= '0;
            result_q       <= '0;
          end
        end

        SeqFetch: begin
          if (fetch_done) begin
            taken_q <= 1'b1;
            seq_q   <= head_seq_i[holder_q];
            if (holder_abort_q) begin
              state_q  <= SeqRecord;
              status_q <= irz_pkg::StatusAborted;
              build_q  <= 1'b1;
            end else begin
              state_q       <= SeqCheck;
              check_start_q <= 1'b1;
            end
          end
        end

        SeqCheck: begin
          if (check_done_i) begin
            if (holder_aborting) begin
              state_q  <= SeqRecord;
              status_q <= irz_pkg::StatusAborted;
              build_q  <= 1'b1;
            end else if (check_bad_i) begin
              state_q  <= SeqRecord;
              status_q <= irz_pkg::StatusBadDescriptor;
              build_q  <= 1'b1;
            end else begin
              state_q     <= SeqRun;
              cmd_start_q <= 1'b1;
              age_q       <= '0;
            end
          end
        end

        SeqRun: begin
          if (err_any) begin
            state_q    <= SeqKill;
            kill_q     <= 1'b1;
            age_q      <= '0;
            status_q   <= err_first.code;
            err_addr_q <= err_first.addr;
          end else if (holder_aborting) begin
            state_q  <= SeqKill;
            kill_q   <= 1'b1;
            age_q    <= '0;
            status_q <= irz_pkg::StatusAborted;
          end else if (settled && units_idle_i) begin
            state_q    <= SeqRecord;
            build_q    <= 1'b1;
            status_q   <= cap_overflow_i ? irz_pkg::StatusOverflow : irz_pkg::StatusOk;
            invalid_q  <= flag_invalid_i;
            overflow_q <= flag_overflow_i;
            count_q    <= count_i;
            result_q   <= result_i;
          end
        end

        SeqKill: begin
          if (settled && units_idle_i) begin
            state_q <= SeqRecord;
            kill_q  <= 1'b0;
            build_q <= 1'b1;
            if (status_q != irz_pkg::StatusAborted) begin
              invalid_q  <= flag_invalid_i;
              overflow_q <= flag_overflow_i;
            end
          end
        end

        SeqRecord: begin
          if (issued_i) begin
            state_q        <= SeqIdle;
            holder_valid_q <= 1'b0;
            holder_abort_q <= 1'b0;
            taken_q        <= 1'b0;
          end
        end

        default: state_q <= SeqIdle;
      endcase
    end
  end

  // command held for the units
  // valid bits are reset because they steer the write engine's region guard
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      region_valid_q <= '0;
    end else if (state_q == SeqCheck && check_done_i) begin
      for (int r = 0; r < irz_pkg::NumRegions; r++) begin
        region_valid_q[r] <= check_region_i[r].valid;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (state_q == SeqCheck && check_done_i) begin
      for (int r = 0; r < irz_pkg::NumRegions; r++) begin
        region_base_q[r]  <= check_region_i[r].base;
        region_limit_q[r] <= check_region_i[r].limit;
      end
      mb_q <= check_mb_i;
      kb_q <= check_kb_i;
      nb_q <= check_nb_i;
    end
  end

  // symbolic has no type, so every unit is given fp32 and all of them agree on the accumulator half
  always_comb begin
    cmd_desc = desc_q;
    if (irz_pkg::irz_opcode_e'(desc_q.opcode) == irz_pkg::OpSymbolic) begin
      cmd_desc.dtype = irz_pkg::TypeFp32;
    end
  end

  assign check_start_o = check_start_q;
  assign check_desc_o  = desc_q;

  assign cmd_start_o   = cmd_start_q;
  assign kill_o        = kill_q;
  assign cmd_o.desc    = cmd_desc;
  assign cmd_o.queue   = holder_q;
  assign cmd_o.seq     = seq_q;
  assign cmd_o.mb      = mb_q;
  assign cmd_o.kb      = kb_q;
  assign cmd_o.nb      = nb_q;

  for (genvar r = 0; r < irz_pkg::NumRegions; r++) begin : gen_region
    assign cmd_o.region[r].valid = region_valid_q[r];
    assign cmd_o.region[r].base  = region_base_q[r];
    assign cmd_o.region[r].limit = region_limit_q[r];
  end

  // queue events
  for (genvar q = 0; q < NumQueues; q++) begin : gen_queue_events
    assign reserve_o[q] = (start_abort && abort_idx == queue_idx_t'(q)) ||
                          (start_dispatch && grant_idx == queue_idx_t'(q));
    assign take_o[q] = (state_q == SeqFetch) && fetch_done && (holder_q == queue_idx_t'(q));
    assign holder_o[q] = holder_valid_q && (holder_q == queue_idx_t'(q));
    assign running_o[q] = busy_o && (holder_q == queue_idx_t'(q));
  end

  // record contents
  assign done_valid_o    = build_q;
  assign done_o.queue_id = holder_q;
  assign done_o.irq      = desc_q.flags[irz_pkg::FlagIrqBit];
  assign done_o.seq      = seq_q;
  assign done_o.tag      = desc_q.tag;
  assign done_o.opcode   = desc_q.opcode[3:0];
  assign done_o.status   = status_q;
  assign done_o.invalid  = invalid_q;
  assign done_o.overflow = overflow_q;
  assign done_o.count    = count_q;
  assign done_o.result   = result_q;
  assign done_o.err_addr = err_addr_q;

  assign busy_o          = holder_valid_q && !holder_abort_q && taken_q;
  assign busy_queue_o    = holder_q;
  assign busy_opcode_o   = desc_q.opcode;

`ifndef SYNTHESIS
  property p_kill_until_idle;
    @(posedge clk_i) disable iff (!rst_ni) kill_q && !(settled && units_idle_i) |=> kill_q;
  endproperty
  assert property (p_kill_until_idle);

  property p_kill_only_while_running;
    @(posedge clk_i) disable iff (!rst_ni) kill_q |-> (state_q == SeqKill);
  endproperty
  assert property (p_kill_only_while_running);

  property p_start_units_idle;
    @(posedge clk_i) disable iff (!rst_ni) cmd_start_q |-> units_idle_i && !kill_q;
  endproperty
  assert property (p_start_units_idle);

  property p_record_after_idle;
    @(posedge clk_i) disable iff (!rst_ni) build_q |-> !kill_q;
  endproperty
  assert property (p_record_after_idle);

  property p_one_decision_at_a_time;
    @(posedge clk_i) disable iff (!rst_ni) (|reserve_o) |=> !(|reserve_o) [* 2];
  endproperty
  assert property (p_one_decision_at_a_time);

  property p_reserve_onehot;
    @(posedge clk_i) disable iff (!rst_ni) $onehot0(
        reserve_o
    );
  endproperty
  assert property (p_reserve_onehot);

  property p_issue_while_recording;
    @(posedge clk_i) disable iff (!rst_ni) issued_i |-> (state_q == SeqRecord) && !build_q;
  endproperty
  assert property (p_issue_while_recording);

  // the units see start and kill through their boundary registers, so idle is not read earlier
  property p_no_record_before_settle;
    @(posedge clk_i) disable iff (!rst_ni) cmd_start_q |=> !build_q [* StartSettle];
  endproperty
  assert property (p_no_record_before_settle);

  property p_kill_held_to_settle;
    @(posedge clk_i) disable iff (!rst_ni) $rose(
        kill_q
    ) |-> kill_q [* StartSettle + 1];
  endproperty
  assert property (p_kill_held_to_settle);

  property p_cmd_stable;
    @(posedge clk_i) disable iff (!rst_ni)
    (state_q == SeqRun || state_q == SeqKill) && !cmd_start_q |-> $stable(
        cmd_o
    );
  endproperty
  assert property (p_cmd_stable);
`endif

endmodule
