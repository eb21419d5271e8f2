module irz_wr_engine_formal #(
    parameter int unsigned WBound = 4,
    parameter bit CheckStrobes = 1'b1,
    parameter int unsigned BeatBufDepth = 4,
    parameter int unsigned AwQueueDepth = 2,
    parameter int unsigned WOutDepth = 2,
    localparam int unsigned NumClients = 2,
    localparam int unsigned AddrW = irz_pkg::AxiAddrW,
    localparam int unsigned StrbW = irz_pkg::AxiStrbW,
    localparam int unsigned ByteIdxW = $clog2(irz_pkg::BeatBytes)
) (
    input logic                                                      clk_i,
    input logic                                                      rst_ni,
    input logic                                                      kill_i,
    input irz_pkg::irz_region_t [irz_pkg::NumRegions-1:0]            region_i,
    input logic                 [         NumClients-1:0]            beat_valid_i,
    input logic                 [         NumClients-1:0][AddrW-1:0] beat_addr_i,
    input logic                 [         NumClients-1:0][      1:0] beat_len_i,
    input logic                 [         NumClients-1:0][      1:0] beat_region_i,
    input logic                 [         NumClients-1:0][StrbW-1:0] beat_strb_i,
    input logic                                                      aw_ready_i,
    input logic                                                      w_ready_i,
    input logic                                                      b_valid_i,
    input logic                 [           ByteIdxW-1:0]            watch_byte_i,
    input logic                 [                    1:0]            b_resp_i
);

  // the region index of a burst is also carried in two address bits, so the burst's region can be
  // found again from its awaddr
  localparam int unsigned TagLsb = 60;
  localparam int unsigned LineW = AddrW - ByteIdxW;
  localparam int unsigned NumOpen = 2;

  function automatic irz_pkg::irz_cfg_t formal_cfg();
    irz_pkg::irz_cfg_t cfg;
    cfg = irz_pkg::IrzTestCfg;
    cfg.NumWrPorts = 1;
    cfg.WrOutstanding = 4;
    return cfg;
  endfunction

  localparam irz_pkg::irz_cfg_t Cfg = formal_cfg();

  irz_pkg::irz_wr_beat_t                  beat          [NumClients];
  logic                  [NumClients-1:0] beat_ready;
  irz_pkg::irz_rec_req_t                  rec;
  logic                                   rec_ready;
  logic                                   rec_done;
  logic                                   rec_err;
  logic                                   rec_idle;
  logic                                   idle;
  logic                                   err_valid;
  irz_pkg::irz_err_t                      err;
  irz_pkg::axi_wr_req_t                   axi_req       [         1];
  irz_pkg::axi_wr_rsp_t                   axi_rsp       [         1];

  // slave side
  logic                                   aw_fire;
  logic                                   w_fire;
  logic                                   b_fire;
  logic                  [   NumOpen-1:0] open_valid_q;
  logic                  [     LineW-1:0] open_line_q   [   NumOpen];
  logic                  [           1:0] open_len_q    [   NumOpen];
  logic                  [           1:0] w_beat_q;
  logic                  [           2:0] b_owed_q;
  logic                  [           2:0] w_wait_q;
  logic                                   open_push;
  logic                                   open_pop;
  logic                  [     LineW-1:0] w_line;
  logic                  [           1:0] w_tag;
  irz_pkg::irz_region_t                   w_region;
  logic                  [           1:0] aw_tag;
  logic                                   w_above_base;
  logic                                   w_at_base;
  logic                                   w_below_limit;
  logic                                   w_at_limit;

  always_comb begin
    rec = '0;
    for (int c = 0; c < NumClients; c++) begin
      beat[c] = '0;
      beat[c].addr = beat_addr_i[c];
      beat[c].len = beat_len_i[c];
      beat[c].region = irz_pkg::irz_region_e'(beat_region_i[c]);
      beat[c].strb = beat_strb_i[c];
      beat[c].last = 1'b0;
    end
    axi_rsp[0] = '0;
    axi_rsp[0].aw_ready = aw_ready_i;
    axi_rsp[0].w_ready = w_ready_i;
    axi_rsp[0].b_valid = b_valid_i;
    axi_rsp[0].b.resp = b_resp_i;
  end

  irz_wr_engine_core #(
      .Cfg         (Cfg),
      .NumClients  (NumClients),
      .BeatBufDepth(BeatBufDepth),
      .AwQueueDepth(AwQueueDepth),
      .WOutDepth   (WOutDepth)
  ) u_dut (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .active_i    (rst_ni),
      .region_i    (region_i),
      .kill_i      (kill_i),
      .idle_o      (idle),
      .err_valid_o (err_valid),
      .err_o       (err),
      .beat_valid_i(beat_valid_i),
      .beat_ready_o(beat_ready),
      .beat_i      (beat),
      .rec_valid_i (1'b0),
      .rec_ready_o (rec_ready),
      .rec_i       (rec),
      .rec_done_o  (rec_done),
      .rec_err_o   (rec_err),
      .rec_idle_o  (rec_idle),
      .axi_req_o   (axi_req),
      .axi_rsp_i   (axi_rsp)
  );

  // memory: bursts whose aw is taken and whose w beats are not all taken, oldest first
  assign aw_fire = axi_req[0].aw_valid && aw_ready_i;
  assign w_fire = axi_req[0].w_valid && w_ready_i;
  assign b_fire = b_valid_i && axi_req[0].b_ready;
  assign open_push = aw_fire;
  assign open_pop = w_fire && axi_req[0].w.last;
  assign aw_tag = axi_req[0].aw.addr[TagLsb+:2];
  assign w_line = open_line_q[0] + LineW'(w_beat_q);
  assign w_tag = open_line_q[0][TagLsb-ByteIdxW+:2];

  always_comb begin
    w_region = '0;
    for (int r = 0; r < irz_pkg::NumRegions; r++) begin
      if (w_tag == 2'(r)) begin
        w_region = region_i[r];
      end
    end
  end

  // a byte is compared by line first, then by its offset in the line
  assign w_above_base = w_line > w_region.base[AddrW-1:ByteIdxW];
  assign w_at_base = w_line == w_region.base[AddrW-1:ByteIdxW];
  assign w_below_limit = w_line < w_region.limit[AddrW-1:ByteIdxW];
  assign w_at_limit = w_line == w_region.limit[AddrW-1:ByteIdxW];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      open_valid_q <= '0;
      w_beat_q <= '0;
      b_owed_q <= '0;
      w_wait_q <= '0;
      for (int i = 0; i < NumOpen; i++) begin
        open_line_q[i] <= '0;
        open_len_q[i]  <= '0;
      end
    end else begin
      if (open_pop) begin
        open_valid_q[0] <= open_valid_q[1];
        open_line_q[0]  <= open_line_q[1];
        open_len_q[0]   <= open_len_q[1];
        open_valid_q[1] <= 1'b0;
      end
      if (open_push) begin
        if (!open_valid_q[0] || (open_pop && !open_valid_q[1])) begin
          open_valid_q[0] <= 1'b1;
          open_line_q[0]  <= axi_req[0].aw.addr[AddrW-1:ByteIdxW];
          open_len_q[0]   <= axi_req[0].aw.len[1:0];
        end else begin
          open_valid_q[1] <= 1'b1;
          open_line_q[1]  <= axi_req[0].aw.addr[AddrW-1:ByteIdxW];
          open_len_q[1]   <= axi_req[0].aw.len[1:0];
        end
      end
      if (w_fire) begin
        w_beat_q <= axi_req[0].w.last ? 2'd0 : w_beat_q + 2'd1;
      end
      b_owed_q <= b_owed_q + 3'(open_pop) - 3'(b_fire);
      if (open_valid_q[0] && !axi_req[0].w_valid) begin
        w_wait_q <= w_wait_q + 3'd1;
      end else begin
        w_wait_q <= '0;
      end
    end
  end

`ifdef FORMAL
  logic first_cycle_q = 1'b1;
  logic kill_q;
  logic idle_q;
  logic active_q;

  always_ff @(posedge clk_i) begin
    first_cycle_q <= 1'b0;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      kill_q   <= 1'b0;
      idle_q   <= 1'b1;
      active_q <= 1'b0;
    end else begin
      active_q <= 1'b1;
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

      // the memory takes w beats only of bursts whose aw it has, keeps at most two such bursts and
      // answers only bursts it has whole
      if (w_ready_i) begin
        assume (open_valid_q[0]);
      end
      if (aw_ready_i) begin
        assume (!open_valid_q[NumOpen-1]);
      end
      if (b_valid_i) begin
        assume (b_owed_q != '0);
      end

      // every aw is one aligned incr burst inside a granule, for a valid region
      if (axi_req[0].aw_valid) begin
        assert (axi_req[0].aw.addr[ByteIdxW-1:0] == '0);
        assert (axi_req[0].aw.len[7:2] == '0);
        assert ({1'b0, axi_req[0].aw.addr[ByteIdxW+:2]} + {1'b0, axi_req[0].aw.len[1:0]} <= 3'd3);
        assert (axi_req[0].aw.size == irz_pkg::AxiSize64B);
        assert (axi_req[0].aw.burst == irz_pkg::AxiBurstIncr);
        assert (aw_tag != 2'd3);
        for (int r = 0; r < irz_pkg::NumRegions; r++) begin
          if (aw_tag == 2'(r)) begin
            assert (region_i[r].valid);
          end
        end
      end

      // wlast ends each burst on beat awlen, and the watched byte lies in the burst's region when
      // strobed
      if (w_fire) begin
        assert (w_region.valid);
        assert (axi_req[0].w.last == (w_beat_q == open_len_q[0]));
        if (CheckStrobes && axi_req[0].w.strb[watch_byte_i]) begin
          assert (w_above_base || (w_at_base && (watch_byte_i >= w_region.base[ByteIdxW-1:0])));
          assert (w_below_limit || (w_at_limit && (watch_byte_i <= w_region.limit[ByteIdxW-1:0])));
        end
      end

      // no w beat comes before its aw is queued, every taken aw gets its w beats, and idle means
      // nothing is left open
      if (axi_req[0].w_valid) begin
        assert (axi_req[0].aw_valid || open_valid_q[0]);
      end
      assert (w_wait_q < 3'(WBound));
      if (idle) begin
        assert (!axi_req[0].aw_valid && !axi_req[0].w_valid);
        assert (open_valid_q == '0 && b_owed_q == '0);
      end
    end else begin
      assert (beat_ready == '0 && !axi_req[0].aw_valid && !axi_req[0].w_valid);
    end
  end

  for (genvar c = 0; c < NumClients; c++) begin : gen_client_check
    always_comb begin
      if (rst_ni) begin
        // the client names its region in the address tag bits as well
        if (beat_valid_i[c]) begin
          assume (beat_addr_i[c][TagLsb+:2] == beat_region_i[c]);
        end
      end
    end
  end

  // the region table changes only between commands, and one byte lane is watched throughout
  irz_pkg::irz_region_t [irz_pkg::NumRegions-1:0] region_q;
  logic                 [           ByteIdxW-1:0] watch_byte_q;

  always_ff @(posedge clk_i) begin
    region_q <= region_i;
    watch_byte_q <= watch_byte_i;
  end

  always_comb begin
    if (!first_cycle_q) begin
      assume (watch_byte_i == watch_byte_q);
    end
    if (!first_cycle_q && rst_ni && active_q && !(kill_i && idle)) begin
      assume (region_i == region_q);
    end
  end
`endif

`ifdef REACH
  // states the bounded proof must reach: every burst slot of the port taken, the b tag queue, the
  // staging buffer, the aw queue and the w queue full, and each queue used past its wrap
  logic       w_push;
  logic [2:0] w_count_q;
  logic [1:0] aw_count_q;
  logic [1:0] w_push_count_q;

  assign w_push = u_dut.gen_port[0].u_port.read_pending_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      w_count_q <= '0;
      aw_count_q <= '0;
      w_push_count_q <= '0;
    end else begin
      if (w_fire && (w_count_q != '1)) begin
        w_count_q <= w_count_q + 1'b1;
      end
      if (aw_fire && (aw_count_q != '1)) begin
        aw_count_q <= aw_count_q + 1'b1;
      end
      if (w_push && (w_push_count_q != '1)) begin
        w_push_count_q <= w_push_count_q + 1'b1;
      end
    end
  end

  always_comb begin
    if (rst_ni) begin
      cover (u_dut.gen_port[0].u_port.burst_cnt_q == 3'(Cfg.WrOutstanding));
      cover (u_dut.gen_port[0].u_port.tag_count == 3'(Cfg.WrOutstanding));
      cover (u_dut.gen_port[0].u_port.staged_beats == 3'(BeatBufDepth));
      cover (u_dut.gen_port[0].u_port.write_beat &&
             (u_dut.gen_port[0].u_port.write_ptr_q == 3'(BeatBufDepth)));
      cover (u_dut.gen_port[0].u_port.aw_queue_count == 2'(AwQueueDepth));
      cover (w_fire && (w_count_q == 3'(BeatBufDepth)));
      cover (aw_fire && (aw_count_q == 2'(AwQueueDepth)));
      cover (u_dut.gen_port[0].u_port.w_count == 2'(WOutDepth));
      cover (w_push && (w_push_count_q == 2'(WOutDepth)));
    end
  end
`endif

endmodule
