module irz_cmd_queue
  import irz_cmd_pkg::*;
(
    input  logic                              clk_i,
    input  logic                              rst_ni,
    input  logic                              access_i,
    input  logic                              write_i,
    input  logic               [         7:0] offset_i,
    input  logic               [        31:0] wdata_i,
    output logic                              refuse_o,
    output logic               [        31:0] rdata_o,
    output logic               [   SlotW-1:0] tail_slot_o,
    input  logic                              holder_i,
    input  logic                              running_i,
    input  logic                              reserve_i,
    input  logic                              take_i,
    input  logic                              issue_i,
    input  logic                              halt_i,
    input  logic                              ack_i,
    output logic                              eligible_o,
    output logic                              abort_work_o,
    output logic                              aborting_o,
    output logic               [ WeightW-1:0] weight_o,
    output logic               [   SlotW-1:0] head_slot_o,
    output logic               [        31:0] head_seq_o,
    output irz_pkg::axi_addr_t                cpl_base_o,
    output logic               [CplSlotW-1:0] issue_slot_o,
    output logic                              issue_phase_o
);

  localparam logic [SlotPtrW-1:0] FullPending = SlotPtrW'(RingSlots);
  localparam logic [CplSizeW-1:0] MaxCplSize = CplSizeW'(irz_pkg::MaxCplRecords);

  logic                                                       enable_q;
  logic                      [                   WeightW-1:0] weight_q;
  logic                                                       abort_q;
  logic                                                       halt_q;
  logic                                                       drop_q;
  logic                      [        irz_pkg::DescWords-1:0] mask_q;
  logic                      [                  SlotPtrW-1:0] head_q;
  logic                      [                  SlotPtrW-1:0] tail_q;
  logic                      [                          31:0] seq_q;
  logic                      [irz_pkg::AxiAddrW-1:CplBaseLsb] cpl_base_q;
  logic                      [                  CplSizeW-1:0] cpl_size_q;
  logic                      [                  CplSlotW-1:0] cpl_write_q;
  logic                      [                  CplSlotW-1:0] cpl_read_q;
  logic                      [                  CplSlotW-1:0] issue_slot_q;
  logic                                                       issue_phase_q;
  logic                      [                 InflightW-1:0] inflight_q;
  logic                                                       ring_free_q;

  logic                      [                  SlotPtrW-1:0] pending;
  logic                                                       ring_full;
  irz_pkg::irz_queue_state_e                                  state;
  logic                                                       cpl_locked;
  logic                                                       is_window;
  logic                      [                  WordIdxW-1:0] word;
  logic                                                       commit;
  logic                                                       abort_done;
  logic                                                       wr_enable;
  logic                                                       wr_weight;
  logic                                                       wr_control;
  logic                                                       wr_doorbell;
  logic                                                       wr_base_lo;
  logic                                                       wr_base_hi;
  logic                                                       wr_size;
  logic                                                       wr_read;
  logic                                                       wr_window;
  logic                                                       cpl_reconfig;
  logic                      [                  CplSizeW-1:0] ring_used;
  logic                      [                  CplSizeW-1:0] ring_claim;

  // derived state
  assign pending = tail_q - head_q;
  assign ring_full = (pending == FullPending);
  assign cpl_locked = enable_q || halt_q || abort_q || (inflight_q != '0);
  assign is_window = offset_i[7];
  assign word = offset_i[WordIdxW+1:2];

  always_comb begin
    if (abort_q) begin
      state = irz_pkg::QueueAborting;
    end else if (halt_q) begin
      state = irz_pkg::QueueHalted;
    end else if (enable_q) begin
      state = irz_pkg::QueueEnabled;
    end else begin
      state = irz_pkg::QueueDisabled;
    end
  end

  // write decode
  assign wr_enable = access_i && write_i && (offset_i == irz_pkg::QRegEnable);
  assign wr_weight = access_i && write_i && (offset_i == irz_pkg::QRegWeight);
  assign wr_control = access_i && write_i && (offset_i == irz_pkg::QRegControl);
  assign wr_doorbell = access_i && write_i && (offset_i == irz_pkg::QRegDoorbell);
  assign wr_base_lo = access_i && write_i && (offset_i == irz_pkg::QRegCplBaseLo);
  assign wr_base_hi = access_i && write_i && (offset_i == irz_pkg::QRegCplBaseHi);
  assign wr_size = access_i && write_i && (offset_i == irz_pkg::QRegCplSize);
  assign wr_read = access_i && write_i && (offset_i == irz_pkg::QRegCplRead);
  assign wr_window = access_i && write_i && is_window;

  assign commit = wr_doorbell && (&mask_q) && !drop_q && !ring_full && !abort_q;

  // refused accesses
  always_comb begin
    refuse_o = 1'b0;
    if (wr_weight && (wdata_i[WeightW-1:0] == '0)) begin
      refuse_o = 1'b1;
    end
    if (wr_doorbell && !commit) begin
      refuse_o = 1'b1;
    end
    if (wr_window && ring_full) begin
      refuse_o = 1'b1;
    end
    if ((wr_base_lo || wr_base_hi || wr_size) && cpl_locked) begin
      refuse_o = 1'b1;
    end
    if (wr_size && (wdata_i > 32'(MaxCplSize))) begin
      refuse_o = 1'b1;
    end
    if (wr_read && (wdata_i >= 32'(cpl_size_q))) begin
      refuse_o = 1'b1;
    end
  end

  assign cpl_reconfig = (wr_base_lo || wr_base_hi || wr_size) && !refuse_o;

  // register reads
  always_comb begin
    rdata_o = '0;
    if (access_i && !write_i) begin
      case (offset_i)
        irz_pkg::QRegEnable: rdata_o[0] = enable_q;
        irz_pkg::QRegWeight: rdata_o[WeightW-1:0] = weight_q;
        irz_pkg::QRegStatus: begin
          rdata_o[1:0] = state;
          rdata_o[8] = drop_q;
          rdata_o[19:16] = pending;
          rdata_o[20] = running_i;
        end
        irz_pkg::QRegHead: rdata_o[SlotPtrW-1:0] = head_q;
        irz_pkg::QRegTail: rdata_o[SlotPtrW-1:0] = tail_q;
        irz_pkg::QRegSeq: rdata_o = seq_q;
        irz_pkg::QRegCplBaseLo: rdata_o[31:CplBaseLsb] = cpl_base_q[31:CplBaseLsb];
        irz_pkg::QRegCplBaseHi: rdata_o = cpl_base_q[63:32];
        irz_pkg::QRegCplSize: rdata_o[CplSizeW-1:0] = cpl_size_q;
        irz_pkg::QRegCplWrite: rdata_o[CplSlotW-1:0] = cpl_write_q;
        irz_pkg::QRegCplRead: rdata_o[CplSlotW-1:0] = cpl_read_q;
        irz_pkg::QRegWordMask: rdata_o = mask_q;
        default: rdata_o = '0;
      endcase
    end
  end

  // enable, weight, abort and halt
  assign abort_done = abort_q && (pending == '0) && !holder_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      enable_q <= 1'b0;
      weight_q <= WeightW'(1);
      abort_q  <= 1'b0;
      halt_q   <= 1'b0;
    end else begin
      if (wr_enable) begin
        enable_q <= wdata_i[0];
      end
      if (wr_weight && !refuse_o) begin
        weight_q <= wdata_i[WeightW-1:0];
      end

      if (abort_done) begin
        abort_q <= 1'b0;
        halt_q  <= 1'b0;
      end
      if (wr_control && wdata_i[irz_pkg::QControlResumeBit] &&
          !wdata_i[irz_pkg::QControlAbortBit] && !abort_q) begin
        halt_q <= 1'b0;
      end
      if (issue_i && halt_i) begin
        halt_q <= 1'b1;
      end
      if (wr_control && wdata_i[irz_pkg::QControlAbortBit]) begin
        abort_q <= 1'b1;
      end
    end
  end

  // word mask, drop flag and ring pointers
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      drop_q <= 1'b0;
      mask_q <= '0;
      head_q <= '0;
      tail_q <= '0;
      seq_q  <= '0;
    end else begin
      if (wr_doorbell) begin
        drop_q <= 1'b0;
        mask_q <= '0;
      end else if (wr_window) begin
        if (ring_full) begin
          drop_q <= 1'b1;
        end else begin
          mask_q[word] <= 1'b1;
        end
      end
      if (commit) begin
        tail_q <= tail_q + 1'b1;
        seq_q  <= seq_q + 1'b1;
      end
      if (take_i) begin
        head_q <= head_q + 1'b1;
      end
    end
  end

  // completion ring
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cpl_base_q    <= '0;
      cpl_size_q    <= '0;
      cpl_write_q   <= '0;
      cpl_read_q    <= '0;
      issue_slot_q  <= '0;
      issue_phase_q <= 1'b1;
      inflight_q    <= '0;
    end else begin
      if (wr_base_lo && !refuse_o) begin
        cpl_base_q[31:CplBaseLsb] <= wdata_i[31:CplBaseLsb];
      end
      if (wr_base_hi && !refuse_o) begin
        cpl_base_q[63:32] <= wdata_i;
      end
      if (wr_size && !refuse_o) begin
        cpl_size_q <= wdata_i[CplSizeW-1:0];
      end

      if (cpl_reconfig) begin
        cpl_write_q   <= '0;
        cpl_read_q    <= '0;
        issue_slot_q  <= '0;
        issue_phase_q <= 1'b1;
      end else begin
        if (wr_read && !refuse_o) begin
          cpl_read_q <= wdata_i[CplSlotW-1:0];
        end
        if (ack_i) begin
          cpl_write_q <= (CplSizeW'(cpl_write_q) + 1'b1 == cpl_size_q) ? '0 : cpl_write_q + 1'b1;
        end
        if (issue_i) begin
          if (CplSizeW'(issue_slot_q) + 1'b1 == cpl_size_q) begin
            issue_slot_q  <= '0;
            issue_phase_q <= !issue_phase_q;
          end else begin
            issue_slot_q <= issue_slot_q + 1'b1;
          end
        end
      end

      if (reserve_i && !ack_i) begin
        inflight_q <= inflight_q + 1'b1;
      end else if (ack_i && !reserve_i) begin
        inflight_q <= inflight_q - 1'b1;
      end
    end
  end

  // free completion slot, one cycle behind the pointers
  assign ring_used = (cpl_write_q >= cpl_read_q) ?
      CplSizeW'(cpl_write_q - cpl_read_q) :
      CplSizeW'(cpl_write_q) + cpl_size_q - CplSizeW'(cpl_read_q);
  assign ring_claim = ring_used + CplSizeW'(inflight_q) + 1'b1;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ring_free_q <= 1'b0;
    end else begin
      ring_free_q <= (cpl_size_q >= CplSizeW'(2)) && (ring_claim < cpl_size_q);
    end
  end

  // outputs
  assign tail_slot_o   = tail_q[SlotW-1:0];
  assign head_slot_o   = head_q[SlotW-1:0];
  assign head_seq_o    = seq_q - 32'(pending);
  assign weight_o      = weight_q;
  assign aborting_o    = abort_q;
  assign eligible_o    = (state == irz_pkg::QueueEnabled) && (pending != '0) && ring_free_q;
  assign abort_work_o  = abort_q && (pending != '0) && ring_free_q;
  assign cpl_base_o    = {cpl_base_q, CplBaseLsb'(0)};
  assign issue_slot_o  = issue_slot_q;
  assign issue_phase_o = issue_phase_q;

`ifndef SYNTHESIS
  property p_pending_bound;
    @(posedge clk_i) disable iff (!rst_ni) pending <= FullPending;
  endproperty
  assert property (p_pending_bound);

  property p_take_needs_pending;
    @(posedge clk_i) disable iff (!rst_ni) take_i |-> pending != '0;
  endproperty
  assert property (p_take_needs_pending);

  property p_reserve_needs_room;
    @(posedge clk_i) disable iff (!rst_ni) reserve_i |-> ring_free_q && (pending != '0);
  endproperty
  assert property (p_reserve_needs_room);

  property p_ack_needs_inflight;
    @(posedge clk_i) disable iff (!rst_ni) ack_i |-> inflight_q != '0;
  endproperty
  assert property (p_ack_needs_inflight);

  property p_issue_needs_inflight;
    @(posedge clk_i) disable iff (!rst_ni) issue_i |-> inflight_q != '0;
  endproperty
  assert property (p_issue_needs_inflight);

  // a reservation always leaves one slot of the ring empty
  property p_reservations_fit;
    @(posedge clk_i) disable iff (!rst_ni) (inflight_q != '0) |-> CplSizeW'(inflight_q) < cpl_size_q;
  endproperty
  assert property (p_reservations_fit);

  property p_cpl_pointers_in_ring;
    @(posedge clk_i) disable iff (!rst_ni) (cpl_size_q != '0) |-> (CplSizeW'(
        cpl_write_q
    ) < cpl_size_q) && (CplSizeW'(
        cpl_read_q
    ) < cpl_size_q) && (CplSizeW'(
        issue_slot_q
    ) < cpl_size_q);
  endproperty
  assert property (p_cpl_pointers_in_ring);

  property p_no_reconfig_in_flight;
    @(posedge clk_i) disable iff (!rst_ni) cpl_reconfig |-> (inflight_q == '0);
  endproperty
  assert property (p_no_reconfig_in_flight);
`endif

endmodule
