module irz_cmd_ring_sva
  import irz_cmd_pkg::*;
#(
    parameter int unsigned NumChecked = NumQueues,
    parameter int unsigned SeqW = 32
) (
    input logic                                          clk_i,
    input logic                                          rst_ni,
    input logic               [NumChecked-1:0]           access_i,
    input logic                                          write_i,
    input logic               [           7:0]           offset_i,
    input logic               [          31:0]           wdata_i,
    input logic               [NumChecked-1:0]           refuse_i,
    input logic               [NumChecked-1:0][    31:0] rdata_i,
    input logic               [NumChecked-1:0]           reserve_i,
    input logic               [NumChecked-1:0]           take_i,
    input logic                                          issued_i,
    input queue_idx_t                                    issued_queue_i,
    input irz_pkg::irz_rec_req_t                         rec_i,
    input logic               [NumChecked-1:0]           ack_i
);

  localparam int unsigned SizeW = CplSizeW + 1;
  localparam logic [SeqW-1:0] MaxOutstanding = SeqW'(RingSlots + 1);
  localparam int unsigned RecordShift = $clog2(irz_pkg::RecordBytes);

  typedef logic [SeqW-1:0] seq_t;

  irz_pkg::irz_record_t                                  record;
  logic                 [NumChecked-1:0]                 claimed;
  logic                 [NumChecked-1:0]                 held;

  assign record = irz_pkg::irz_record_t'(rec_i.data);

  for (genvar q = 0; q < NumChecked; q++) begin : gen_queue
    logic                      wr_doorbell;
    logic                      wr_base_lo;
    logic                      wr_base_hi;
    logic                      wr_size;
    logic                      wr_read;
    logic                      commit;
    logic                      reconfig;
    logic                      read_moves;
    logic                      issue;
    logic [       SizeW-1:0]   advance;
    logic [       SizeW-1:0]   readable;
    logic                      advance_ok;
    seq_t                      outstanding;
    seq_t                      expect_pending;
    irz_pkg::axi_addr_t        expect_addr;

    logic                      claimed_q;
    logic                      held_q;
    seq_t                      commits_q;
    seq_t                      records_q;
    logic [             3:0]   unacked_q;
    logic [irz_pkg::AxiAddrW-1:CplBaseLsb] base_q;
    logic [    CplSizeW-1:0]   size_q;
    logic [    CplSlotW-1:0]   slot_q;
    logic                      phase_q;
    logic [    CplSlotW-1:0]   read_q;
    logic [       SizeW-1:0]   filled_q;
    logic                      tracked_q;

    // accepted register writes
    assign wr_doorbell = access_i[q] && write_i && (offset_i == irz_pkg::QRegDoorbell);
    assign wr_base_lo = access_i[q] && write_i && (offset_i == irz_pkg::QRegCplBaseLo);
    assign wr_base_hi = access_i[q] && write_i && (offset_i == irz_pkg::QRegCplBaseHi);
    assign wr_size = access_i[q] && write_i && (offset_i == irz_pkg::QRegCplSize);
    assign wr_read = access_i[q] && write_i && (offset_i == irz_pkg::QRegCplRead);
    assign commit = wr_doorbell && !refuse_i[q];
    assign reconfig = (wr_base_lo || wr_base_hi || wr_size) && !refuse_i[q];
    assign read_moves = wr_read && !refuse_i[q];
    assign issue = issued_i && (issued_queue_i == queue_idx_t'(q));

    // software may move the read index only over records whose b response has arrived
    assign advance = (wdata_i[CplSlotW-1:0] >= read_q) ?
        SizeW'(wdata_i[CplSlotW-1:0] - read_q) :
        SizeW'(wdata_i[CplSlotW-1:0]) + SizeW'(size_q) - SizeW'(read_q);
    assign readable = filled_q - SizeW'(unacked_q);
    assign advance_ok = advance <= readable;

    assign claimed[q] = claimed_q;
    assign held[q] = held_q;
    assign outstanding = commits_q - records_q;
    assign expect_pending = outstanding - seq_t'(held_q);
    assign expect_addr = {base_q, CplBaseLsb'(0)} + (irz_pkg::axi_addr_t'(slot_q) << RecordShift);

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        commits_q    <= '0;
        records_q    <= '0;
        claimed_q <= 1'b0;
        held_q    <= 1'b0;
        unacked_q    <= '0;
      end else begin
        commits_q <= commits_q + seq_t'(commit);
        records_q <= records_q + seq_t'(issue);
        if (reserve_i[q]) begin
          claimed_q <= 1'b1;
        end else if (issue) begin
          claimed_q <= 1'b0;
        end
        if (take_i[q]) begin
          held_q <= 1'b1;
        end else if (issue) begin
          held_q <= 1'b0;
        end
        unacked_q <= unacked_q + 4'(issue) - 4'(ack_i[q]);
      end
    end

    // completion ring as software sees it
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        base_q    <= '0;
        size_q    <= '0;
        slot_q    <= '0;
        phase_q   <= 1'b1;
        read_q    <= '0;
        filled_q  <= '0;
        tracked_q <= 1'b1;
      end else if (reconfig) begin
        if (wr_base_lo) begin
          base_q[31:CplBaseLsb] <= wdata_i[31:CplBaseLsb];
        end
        if (wr_base_hi) begin
          base_q[63:32] <= wdata_i;
        end
        if (wr_size) begin
          size_q <= wdata_i[CplSizeW-1:0];
        end
        slot_q    <= '0;
        phase_q   <= 1'b1;
        read_q    <= '0;
        filled_q  <= '0;
        tracked_q <= 1'b1;
      end else begin
        if (issue) begin
          if (CplSizeW'(slot_q) + 1'b1 == size_q) begin
            slot_q  <= '0;
            phase_q <= !phase_q;
          end else begin
            slot_q <= slot_q + 1'b1;
          end
        end
        if (read_moves) begin
          read_q   <= wdata_i[CplSlotW-1:0];
          filled_q <= filled_q + SizeW'(issue) - advance;
          if (!advance_ok) begin
            tracked_q <= 1'b0;
          end
        end else begin
          filled_q <= filled_q + SizeW'(issue);
        end
      end
    end

`ifdef FORMAL
    always_comb begin
      if (rst_ni && read_moves) begin
        assume (advance_ok);
      end
    end

    always_comb begin
      if (rst_ni) begin
        assert (outstanding <= MaxOutstanding);
        if (issue) begin
          assert (outstanding != '0);
          assert (seq_t'(record.seq) == records_q);
          assert (held_q && claimed_q);
          assert (rec_i.addr == expect_addr);
          assert (record.phase == phase_q);
          assert (!tracked_q || (filled_q + 1'b1 < SizeW'(size_q)));
        end
        if (access_i[q] && !write_i && (offset_i == irz_pkg::QRegSeq)) begin
          assert (seq_t'(rdata_i[q]) == commits_q);
        end
        if (access_i[q] && !write_i && (offset_i == irz_pkg::QRegStatus)) begin
          assert (seq_t'(rdata_i[q][19:16]) == expect_pending);
        end
        if (take_i[q]) begin
          assert (claimed_q && (held == '0));
        end
        if (reserve_i[q]) begin
          assert (claimed == '0);
        end
        if (reconfig) begin
          assert (!claimed_q && (unacked_q == '0));
        end
        if (ack_i[q]) begin
          assert (unacked_q != '0);
        end
      end
    end
`else
    outstanding_bound_a :
    assert property (@(posedge clk_i) disable iff (!rst_ni) outstanding <= MaxOutstanding);
    record_committed_a :
    assert property (@(posedge clk_i) disable iff (!rst_ni) issue |-> outstanding != '0);
    record_in_order_a :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        issue |-> seq_t'(record.seq) == records_q);
    record_of_held_a :
    assert property (@(posedge clk_i) disable iff (!rst_ni) issue |-> held_q && claimed_q);
    record_slot_a :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        issue |-> rec_i.addr == expect_addr && record.phase == phase_q);
    ring_not_overrun_a :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        issue && tracked_q |-> filled_q + 1'b1 < SizeW'(size_q));
    seq_register_a :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        access_i[q] && !write_i && offset_i == irz_pkg::QRegSeq |-> seq_t'(rdata_i[q]) == commits_q);
    pending_register_a :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        access_i[q] && !write_i && offset_i == irz_pkg::QRegStatus |->
        seq_t'(rdata_i[q][19:16]) == expect_pending);
    take_after_reserve_a :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        take_i[q] |-> claimed_q && held == '0);
    reserve_alone_a :
    assert property (@(posedge clk_i) disable iff (!rst_ni) reserve_i[q] |-> claimed == '0);
    reconfig_quiet_a :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        reconfig |-> !claimed_q && unacked_q == '0);
    ack_after_issue_a :
    assert property (@(posedge clk_i) disable iff (!rst_ni) ack_i[q] |-> unacked_q != '0);
`endif
  end

endmodule
