module irz_rd_engine_formal #(
    parameter int unsigned NumIds = 2,
    parameter int unsigned ReturnBound = 10,
    parameter int unsigned OutDepth = 2,
    localparam int unsigned NumClients = 2,
    localparam int unsigned NumPorts = 2,
    localparam int unsigned IdW = $clog2(NumIds),
    localparam int unsigned OffsetW = 2
) (
    input logic                               clk_i,
    input logic                               rst_ni,
    input logic                               kill_i,
    input logic [NumClients-1:0]              req_valid_i,
    input logic [NumClients-1:0]              req_port_i,
    input logic [NumClients-1:0][OffsetW-1:0] req_offset_i,
    input logic [NumClients-1:0][OffsetW-1:0] req_len_i,
    input logic [NumClients-1:0]              req_mark_i,
    input logic [NumClients-1:0]              rsp_ready_i,
    input logic [  NumPorts-1:0]              ar_ready_i,
    input logic [  NumPorts-1:0]              r_valid_i,
    input logic [  NumPorts-1:0][    IdW-1:0] r_id_i,
    input logic [  NumPorts-1:0]              r_err_i
);

  // two bursts are watched: the first marked one (a) and the next request of the same client (b)
  localparam int unsigned NumMarks = 2;
  localparam int unsigned MarkA = 0;
  localparam int unsigned MarkB = 1;

  // request address fields; the memory returns the beat address as data, so every beat names its
  // client, its position in the granule and the watched burst it belongs to
  localparam int unsigned OffsetLsb = 6;
  localparam int unsigned PortBit = 8;
  localparam int unsigned ClientBit = 9;
  localparam int unsigned MarkLsb = 10;
  localparam int unsigned TagW = MarkLsb + NumMarks - OffsetLsb;
  localparam int unsigned ErrBit = TagW;
  localparam int unsigned TagClient = ClientBit - OffsetLsb;
  localparam int unsigned TagMark = MarkLsb - OffsetLsb;

  typedef logic [TagW-1:0] tag_t;

  function automatic irz_pkg::irz_cfg_t formal_cfg();
    irz_pkg::irz_cfg_t cfg;
    cfg = irz_pkg::IrzTestCfg;
    cfg.NumRdPorts = NumPorts;
    cfg.RdIds = NumIds;
    return cfg;
  endfunction

  localparam irz_pkg::irz_cfg_t Cfg = formal_cfg();

  logic                                  idle;
  logic                                  err_valid;
  irz_pkg::irz_err_t                     err;
  logic                 [NumClients-1:0] req_ready;
  irz_pkg::irz_rd_req_t                  req            [NumClients];
  logic                 [NumClients-1:0] rsp_valid;
  irz_pkg::irz_rd_rsp_t                  rsp            [NumClients];
  irz_pkg::axi_rd_req_t                  axi_req        [  NumPorts];
  irz_pkg::axi_rd_rsp_t                  axi_rsp        [  NumPorts];

  // client side
  logic                 [NumClients-1:0] req_take;
  logic                 [NumClients-1:0] rsp_take;
  logic                 [NumClients-1:0] req_stall_q;
  irz_pkg::irz_rd_req_t                  req_held_q     [NumClients];
  logic                 [NumClients-1:0] rsp_stall_q;
  logic                 [      TagW+2:0] rsp_held_q     [NumClients];
  logic                 [  NumMarks-1:0] req_mark       [NumClients];

  // watched bursts
  logic                 [  NumMarks-1:0] mark_valid_q;
  logic                                  mark_client_q;
  logic                 [  NumMarks-1:0] mark_done_q;
  logic                 [  NumMarks-1:0] mark_arrived_q;
  logic                 [  NumMarks-1:0] mark_err_q;
  logic                 [   OffsetW-1:0] mark_offset_q  [  NumMarks];
  logic                 [   OffsetW-1:0] mark_len_q     [  NumMarks];
  logic                 [   OffsetW-1:0] mark_beat_q    [  NumMarks];
  logic                 [           3:0] starve_q;

  // memory side
  logic                 [  NumPorts-1:0] ar_take;
  logic                 [  NumPorts-1:0] r_take;
  logic                 [  NumPorts-1:0] ar_stall_q;
  irz_pkg::axi_ax_t                      ar_held_q      [  NumPorts];
  logic                 [    NumIds-1:0] owed_q         [  NumPorts];
  tag_t                                  tag_q          [  NumPorts] [NumIds];
  logic                 [   OffsetW-1:0] len_q          [  NumPorts] [NumIds];
  logic                 [   OffsetW-1:0] count_q        [  NumPorts] [NumIds];
  logic                 [  NumPorts-1:0] r_last;
  tag_t                                  r_tag          [  NumPorts];

  irz_rd_engine_core #(
      .Cfg           (Cfg),
      .NumClients    (NumClients),
      .ClientOutDepth(OutDepth)
  ) u_dut (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .active_i   (rst_ni),
      .kill_i     (kill_i),
      .idle_o     (idle),
      .err_valid_o(err_valid),
      .err_o      (err),
      .req_valid_i(req_valid_i),
      .req_ready_o(req_ready),
      .req_i      (req),
      .rsp_valid_o(rsp_valid),
      .rsp_ready_i(rsp_ready_i),
      .rsp_o      (rsp),
      .axi_req_o  (axi_req),
      .axi_rsp_i  (axi_rsp)
  );

  // requests; a request is b when it is the first one of a's client after a
  for (genvar c = 0; c < NumClients; c++) begin : gen_req
    always_comb begin
      req_mark[c] = '0;
      req_mark[c][MarkA] = req_mark_i[c] && !mark_valid_q[MarkA];
      req_mark[c][MarkB] = mark_valid_q[MarkA] && !mark_valid_q[MarkB] && (mark_client_q == 1'(c));

      req[c] = '0;
      req[c].addr[OffsetLsb+:OffsetW] = req_offset_i[c];
      req[c].addr[PortBit] = req_port_i[c];
      req[c].addr[ClientBit] = 1'(c);
      req[c].addr[MarkLsb+:NumMarks] = req_mark[c];
      req[c].len = req_len_i[c];
    end

    assign req_take[c] = req_valid_i[c] && req_ready[c];
    assign rsp_take[c] = rsp_valid[c] && rsp_ready_i[c];
  end

  // memory answers
  for (genvar p = 0; p < NumPorts; p++) begin : gen_mem
    assign r_tag[p]  = tag_q[p][r_id_i[p]] + tag_t'(count_q[p][r_id_i[p]]);
    assign r_last[p] = (count_q[p][r_id_i[p]] == len_q[p][r_id_i[p]]);

    always_comb begin
      axi_rsp[p] = '0;
      axi_rsp[p].ar_ready = ar_ready_i[p];
      axi_rsp[p].r_valid = r_valid_i[p];
      axi_rsp[p].r.id = irz_pkg::AxiIdW'(r_id_i[p]);
      axi_rsp[p].r.data[TagW-1:0] = r_tag[p];
      axi_rsp[p].r.data[ErrBit] = r_err_i[p];
      axi_rsp[p].r.resp = r_err_i[p] ? irz_pkg::AxiRespSlverr : irz_pkg::AxiRespOkay;
      axi_rsp[p].r.last = r_last[p];
    end

    assign ar_take[p] = axi_req[p].ar_valid && ar_ready_i[p];
    assign r_take[p]  = r_valid_i[p] && axi_req[p].r_ready;
  end

  // client bookkeeping
  for (genvar c = 0; c < NumClients; c++) begin : gen_client
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        req_stall_q[c] <= 1'b0;
        req_held_q[c]  <= '0;
        rsp_stall_q[c] <= 1'b0;
        rsp_held_q[c]  <= '0;
      end else begin
        req_stall_q[c] <= req_valid_i[c] && !req_ready[c] && !kill_i;
        req_held_q[c]  <= req[c];
        rsp_stall_q[c] <= rsp_valid[c] && !rsp_ready_i[c] && !kill_i;
        rsp_held_q[c]  <= {rsp[c].err, rsp[c].last, rsp[c].data[ErrBit:0]};
      end
    end
  end

  // watched bursts
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      mark_valid_q <= '0;
      mark_client_q <= 1'b0;
      mark_done_q <= '0;
      mark_arrived_q <= '0;
      mark_err_q <= '0;
      for (int m = 0; m < NumMarks; m++) begin
        mark_offset_q[m] <= '0;
        mark_len_q[m] <= '0;
        mark_beat_q[m] <= '0;
      end
      starve_q <= '0;
    end else if (kill_i) begin
      mark_valid_q <= '0;
      mark_done_q <= '0;
      mark_arrived_q <= '0;
      mark_err_q <= '0;
      starve_q <= '0;
    end else begin
      for (int c = 0; c < NumClients; c++) begin
        for (int m = 0; m < NumMarks; m++) begin
          if (req_take[c] && req_mark[c][m]) begin
            mark_valid_q[m] <= 1'b1;
            mark_offset_q[m] <= req_offset_i[c];
            mark_len_q[m] <= req_len_i[c];
            mark_beat_q[m] <= '0;
            if (m == MarkA) begin
              mark_client_q <= 1'(c);
            end
          end
          if (rsp_take[c] && rsp[c].data[TagMark+m]) begin
            mark_beat_q[m] <= mark_beat_q[m] + 1'b1;
            if (rsp[c].last) begin
              mark_done_q[m] <= 1'b1;
            end
          end
        end
      end
      for (int p = 0; p < NumPorts; p++) begin
        for (int m = 0; m < NumMarks; m++) begin
          if (r_take[p] && r_tag[p][TagMark+m]) begin
            mark_err_q[m] <= mark_err_q[m] || r_err_i[p];
            if (r_last[p]) begin
              mark_arrived_q[m] <= 1'b1;
            end
          end
        end
      end

      // b waits at the head of its client once a is returned
      if (mark_done_q[MarkA] && mark_arrived_q[MarkB] && !mark_done_q[MarkB] &&
          rsp_ready_i[mark_client_q] && !rsp_valid[mark_client_q]) begin
        starve_q <= starve_q + 1'b1;
      end else begin
        starve_q <= '0;
      end
    end
  end

  // memory bookkeeping
  for (genvar p = 0; p < NumPorts; p++) begin : gen_port
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        ar_stall_q[p] <= 1'b0;
        ar_held_q[p] <= '0;
        owed_q[p] <= '0;
        for (int i = 0; i < NumIds; i++) begin
          tag_q[p][i]   <= '0;
          len_q[p][i]   <= '0;
          count_q[p][i] <= '0;
        end
      end else begin
        ar_stall_q[p] <= axi_req[p].ar_valid && !ar_ready_i[p];
        ar_held_q[p]  <= axi_req[p].ar;
        for (int i = 0; i < NumIds; i++) begin
          if (r_take[p] && (r_id_i[p] == IdW'(i))) begin
            count_q[p][i] <= count_q[p][i] + 1'b1;
            if (r_last[p]) begin
              owed_q[p][i] <= 1'b0;
            end
          end
          if (ar_take[p] && (axi_req[p].ar.id[IdW-1:0] == IdW'(i))) begin
            owed_q[p][i]  <= 1'b1;
            tag_q[p][i]   <= axi_req[p].ar.addr[OffsetLsb+:TagW];
            len_q[p][i]   <= axi_req[p].ar.len[OffsetW-1:0];
            count_q[p][i] <= '0;
          end
        end
      end
    end
  end

`ifdef FORMAL
  logic first_cycle_q = 1'b1;
  logic kill_q;
  logic idle_q;

  always_ff @(posedge clk_i) begin
    first_cycle_q <= 1'b0;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      kill_q   <= 1'b0;
      idle_q   <= 1'b1;
    end else begin
      kill_q   <= kill_i;
      idle_q   <= idle;
    end
  end

  always_comb begin
    if (first_cycle_q) begin
      assume (!rst_ni);
    end
    if (rst_ni) begin
      // kill is held until the engine is idle
      if (kill_q && !kill_i) begin
        assume (idle_q);
      end

      // a is chosen on one client only
      assume (!(req_valid_i[0] && req_mark[0][MarkA] && req_valid_i[1] && req_mark[1][MarkA]));

      // b leaves the head of its client within the bound once a is returned
      assert (starve_q < 4'(ReturnBound));

      // nothing watched is left behind when the engine is idle
      if (idle) begin
        assert ((mark_valid_q & ~mark_done_q) == '0);
      end
    end
  end

  for (genvar c = 0; c < NumClients; c++) begin : gen_client_check
    logic [OffsetW-1:0] rsp_offset;

    assign rsp_offset = rsp[c].data[0+:OffsetW];

    always_comb begin
      if (rst_ni) begin
        // requests stay within one granule and are held until taken
        assume ({1'b0, req_offset_i[c]} + {1'b0, req_len_i[c]} <= 3'd3);
        if (req_stall_q[c] && !kill_i) begin
          assume (req_valid_i[c] && (req[c] == req_held_q[c]));
        end

        // every beat goes to its own client; a watched burst comes back once, whole, in address
        // order and with its error flag, and b never starts before a is finished
        if (rsp_valid[c]) begin
          assert (rsp[c].data[TagClient] == 1'(c));
          for (int m = 0; m < NumMarks; m++) begin
            if (rsp[c].data[TagMark+m]) begin
              assert (mark_valid_q[m] && !mark_done_q[m] && mark_arrived_q[m]);
              assert (rsp_offset == mark_offset_q[m] + mark_beat_q[m]);
              assert (rsp[c].last == (mark_beat_q[m] == mark_len_q[m]));
              assert (rsp[c].err == mark_err_q[m]);
            end
          end
          if (rsp[c].data[TagMark+MarkB]) begin
            assert (mark_done_q[MarkA]);
          end
        end
        if (rsp_stall_q[c] && !kill_i) begin
          assert (rsp_valid[c] &&
                  ({rsp[c].err, rsp[c].last, rsp[c].data[ErrBit:0]} == rsp_held_q[c]));
        end
      end else begin
        assert (!req_ready[c] && !rsp_valid[c]);
      end
    end
  end

  for (genvar p = 0; p < NumPorts; p++) begin : gen_port_check
    always_comb begin
      if (rst_ni) begin
        // the memory answers only owed bursts
        if (r_valid_i[p]) begin
          assume (owed_q[p][r_id_i[p]]);
        end

        // no id is reused while the memory owes beats on it, and every ar is well formed
        if (axi_req[p].ar_valid) begin
          assert (axi_req[p].ar.id[irz_pkg::AxiIdW-1:IdW] == '0);
          assert (axi_req[p].ar.addr[PortBit] == 1'(p));
          assert (axi_req[p].ar.addr[OffsetLsb-1:0] == '0);
          assert (axi_req[p].ar.len[7:OffsetW] == '0);
          assert (axi_req[p].ar.size == irz_pkg::AxiSize64B);
          assert (axi_req[p].ar.burst == irz_pkg::AxiBurstIncr);
        end
        if (ar_take[p]) begin
          assert (!owed_q[p][axi_req[p].ar.id[IdW-1:0]]);
        end
        if (ar_stall_q[p]) begin
          assert (axi_req[p].ar_valid && (axi_req[p].ar.id == ar_held_q[p].id) &&
                  (axi_req[p].ar.addr[MarkLsb+NumMarks-1:0] ==
                   ar_held_q[p].addr[MarkLsb+NumMarks-1:0]) &&
                  (axi_req[p].ar.len == ar_held_q[p].len));
        end
        assert (axi_req[p].r_ready);
        if (idle) begin
          assert (owed_q[p] == '0);
        end
      end else begin
        assert (!axi_req[p].ar_valid && !axi_req[p].r_ready);
      end
    end
  end
`endif

`ifdef REACH
  // states the bounded proof must reach: a full id table and full reorder slots on a port, a third
  // burst on a port, which reuses an id and a reorder slot, and a full client output queue that
  // takes a beat past its wrap
  logic       out_push;
  logic [1:0] ar_count_q;
  logic [1:0] out_count_q;

  assign out_push = u_dut.gen_client[0].u_client.rd_valid_q && !kill_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ar_count_q  <= '0;
      out_count_q <= '0;
    end else begin
      if (ar_take[0] && (ar_count_q != 2'd3)) begin
        ar_count_q <= ar_count_q + 1'b1;
      end
      if (out_push && (out_count_q != 2'd3)) begin
        out_count_q <= out_count_q + 1'b1;
      end
    end
  end

  always_comb begin
    if (rst_ni) begin
      cover (u_dut.gen_port[0].u_port.id_busy_q == '1);
      cover (u_dut.gen_port[0].u_port.slot_busy_q == '1);
      cover (ar_count_q == 2'd3);
      cover (u_dut.gen_client[0].u_client.out_count == 2'(OutDepth));
      cover (out_push && (out_count_q == 2'(OutDepth)));
    end
  end
`endif

endmodule
