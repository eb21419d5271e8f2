module irz_meta_rowptr (
    input  logic                   clk_i,
    input  logic                   rst_ni,
    input  logic                   start_i,
    // only the row pointer fields are used
    /* verilator lint_off UNUSEDSIGNAL */
    input  irz_pkg::irz_cmd_t      cmd_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                   kill_i,
    output logic                   busy_o,
    output logic                   err_valid_o,
    output irz_pkg::irz_err_t      err_o,
    output logic                   rd_req_valid_o,
    input  logic                   rd_req_ready_i,
    output irz_pkg::irz_rd_req_t   rd_req_o,
    input  logic                   rd_rsp_valid_i,
    output logic                   rd_rsp_ready_o,
    /* verilator lint_off UNUSEDSIGNAL */
    input  irz_pkg::irz_rd_rsp_t   rd_rsp_i,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic                   row_valid_o,
    input  logic                   row_ready_i,
    output irz_pkg::irz_spmv_row_t row_o
);

  import irz_pkg::*;

  localparam int unsigned BufBeats = 8;
  localparam int unsigned CreditW = $clog2(BufBeats + 1);
  localparam int unsigned EntryW = BlkDimW + 1;
  localparam int unsigned BeatCountW = AxiAddrW - 6;
  localparam int unsigned EntriesPerBeat = BeatBytes / 8;
  localparam int unsigned PosW = $clog2(EntriesPerBeat);

  typedef logic [BeatCountW-1:0] beat_count_t;

  logic                                   active_q;
  logic                                   halted_q;
  logic                                   hold_q;
  axi_addr_t                              req_addr_q;
  beat_count_t                            req_left_q;
  logic          [           CreditW-1:0] credit_used_q;
  logic          [            EntryW-1:0] entry_q;
  axi_addr_t                              entry_addr_q;
  logic          [                  63:0] prev_q;
  logic                                   row_valid_q;
  irz_spmv_row_t                          row_q;
  logic                                   err_valid_q;
  irz_err_t                               err_q;

  logic          [                   2:0] burst_beats;
  logic          [                   1:0] to_granule;
  logic                                   req_fire;
  logic                                   buf_valid;
  logic                                   buf_pop;
  axi_data_t                              buf_data;
  /* verilator lint_off UNUSEDSIGNAL */
  logic          [$clog2(BufBeats+1)-1:0] buf_count;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                                   buf_in_ready;
  logic          [              PosW-1:0] entry_pos;
  logic          [                  63:0] entry_value;
  logic                                   walk;
  logic                                   out_free;
  logic                                   last_entry;
  logic                                   bad_first;
  logic                                   bad_order;
  logic                                   bad_last;
  logic                                   over_nnz;
  logic                                   emit;

  // request stream
  assign to_granule = 2'd3 - req_addr_q[7:6];
  assign burst_beats = (req_left_q < beat_count_t'(to_granule) + 1'b1) ? 3'(req_left_q) :
      3'(to_granule) + 3'd1;
  assign rd_req_valid_o = active_q && !halted_q && (req_left_q != '0) &&
      (CreditW'(credit_used_q) + CreditW'(burst_beats) <= CreditW'(BufBeats));
  assign rd_req_o = '{addr: req_addr_q, len: 2'(burst_beats - 3'd1)};
  assign req_fire = rd_req_valid_o && rd_req_ready_i;

  // response buffer, sized by the credits
  irz_fifo_ram #(
      .T    (axi_data_t),
      .Depth(BufBeats)
  ) u_buf (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (kill_i || start_i),
      .in_valid_i (rd_rsp_valid_i && !kill_i),
      .in_ready_o (buf_in_ready),
      .in_data_i  (rd_rsp_i.data),
      .out_valid_o(buf_valid),
      .out_ready_i(buf_pop),
      .out_data_o (buf_data),
      .count_o    (buf_count)
  );

  assign rd_rsp_ready_o = buf_in_ready || kill_i;

  // entry walk
  assign entry_pos = entry_addr_q[3+:PosW];
  assign entry_value = buf_data[64*entry_pos+:64];
  assign last_entry = (entry_q == EntryW'(cmd_i.mb));
  assign out_free = !row_valid_q || row_ready_i;
  assign walk = active_q && !halted_q && buf_valid && out_free;
  assign buf_pop = walk && ((entry_pos == PosW'(EntriesPerBeat - 1)) || last_entry);

  assign bad_first = (entry_q == '0) && (entry_value != '0);
  assign bad_order = (entry_q != '0) && (entry_value < prev_q);
  assign bad_last = last_entry && (entry_value != cmd_i.desc.a_nnz);
  assign over_nnz = entry_value > cmd_i.desc.a_nnz;
  assign emit = walk && (entry_q != '0) && !bad_order && !bad_last && !hold_q && !over_nnz;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      active_q <= 1'b0;
      halted_q <= 1'b0;
      hold_q <= 1'b0;
      req_addr_q <= '0;
      req_left_q <= '0;
      credit_used_q <= '0;
      entry_q <= '0;
      entry_addr_q <= '0;
      prev_q <= '0;
      row_valid_q <= 1'b0;
      row_q <= '0;
      err_valid_q <= 1'b0;
      err_q <= '{code: StatusOk, addr: '0};
    end else if (kill_i) begin
      active_q <= 1'b0;
      halted_q <= 1'b0;
      hold_q <= 1'b0;
      req_left_q <= '0;
      credit_used_q <= '0;
      row_valid_q <= 1'b0;
      err_valid_q <= 1'b0;
    end else if (start_i) begin
      active_q <= 1'b1;
      halted_q <= 1'b0;
      hold_q <= 1'b0;
      req_addr_q <= {cmd_i.desc.a_rowptr[AxiAddrW-1:6], 6'd0};
      req_left_q <= beat_count_t'(((cmd_i.desc.a_rowptr + {31'd0, cmd_i.mb, 3'd0}) >> 6) -
                                  (cmd_i.desc.a_rowptr >> 6)) + 1'b1;
      credit_used_q <= '0;
      entry_q <= '0;
      entry_addr_q <= cmd_i.desc.a_rowptr;
      prev_q <= '0;
      row_valid_q <= 1'b0;
      err_valid_q <= 1'b0;
    end else begin
      err_valid_q <= 1'b0;

      if (req_fire) begin
        req_addr_q <= req_addr_q + {55'd0, burst_beats, 6'd0};
        req_left_q <= req_left_q - beat_count_t'(burst_beats);
      end
      credit_used_q <= credit_used_q + (req_fire ? CreditW'(burst_beats) : '0) - CreditW'(buf_pop);

      // a read error is reported by the read engine; the walk stops until the kill
      if (rd_rsp_valid_i && rd_rsp_i.err) begin
        halted_q <= 1'b1;
      end

      if (row_valid_q && row_ready_i) begin
        row_valid_q <= 1'b0;
      end

      if (walk) begin
        entry_q <= entry_q + 1'b1;
        entry_addr_q <= entry_addr_q + 64'd8;
        prev_q <= entry_value;
        if (bad_first || bad_order || bad_last) begin
          halted_q <= 1'b1;
          err_valid_q <= 1'b1;
          err_q <= '{code: StatusBadRowptr, addr: entry_addr_q};
        end else if (last_entry) begin
          active_q <= 1'b0;
        end
        if (over_nnz) begin
          hold_q <= 1'b1;
        end
      end

      if (emit) begin
        row_valid_q <= 1'b1;
        row_q <= '{
            row: BlkDimW'(entry_q - 1'b1),
            first: BlkIdxW'(prev_q),
            count: BlkIdxW'(entry_value - prev_q)
        };
      end
    end
  end

  assign row_valid_o = row_valid_q;
  assign row_o = row_q;
  assign err_valid_o = err_valid_q;
  assign err_o = err_q;
  assign busy_o = active_q || halted_q || row_valid_q || (credit_used_q != '0) || err_valid_q;

`ifndef SYNTHESIS
  property p_req_hold;
    @(posedge clk_i) disable iff (!rst_ni || kill_i)
    rd_req_valid_o && !rd_req_ready_i |=> rd_req_valid_o && $stable(
        rd_req_o
    );
  endproperty
  assert property (p_req_hold);

  property p_rsp_has_credit;
    @(posedge clk_i) disable iff (!rst_ni || kill_i) rd_rsp_valid_i |-> buf_in_ready;
  endproperty
  assert property (p_rsp_has_credit);

  property p_row_hold;
    @(posedge clk_i) disable iff (!rst_ni || kill_i)
    row_valid_o && !row_ready_i |=> row_valid_o && $stable(
        row_o
    );
  endproperty
  assert property (p_row_hold);

  property p_burst_in_granule;
    @(posedge clk_i) disable iff (!rst_ni)
    rd_req_valid_o |-> (32'(rd_req_o.addr[7:6]) + 32'(rd_req_o.len)) < 32'd4;
  endproperty
  assert property (p_burst_in_granule);

  property p_credit_bound;
    @(posedge clk_i) disable iff (!rst_ni) credit_used_q <= CreditW'(BufBeats);
  endproperty
  assert property (p_credit_bound);
`endif

endmodule
