module irz_wr_engine_formal #(
    parameter int unsigned WBound = 4,
    parameter bit CheckStrobes = 1'b1,
    parameter int unsigned BeatBufDepth = 4,
    parameter int unsigned AwQueueDepth = 2,
    parameter int unsigned WOutDepth = 2,
    parameter int unsigned MergeHold = 3,
    parameter bit Records = 1'b1,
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
    input logic                                                      rec_valid_i,
    input logic                 [              AddrW-1:0]            rec_addr_i,
    input logic                                                      aw_ready_i,
    input logic                                                      w_ready_i,
    input logic                                                      b_valid_i,
    input logic                 [           ByteIdxW-1:0]            watch_byte_i,
    input logic                 [                    1:0]            b_resp_i
);

  // every beat carries in its low data bits the region index of its burst, a record flag and the
  // low bits of its own line address, so the slave can tell where a w beat came from
  localparam int unsigned RecBit = 2;
  localparam int unsigned LineTagLsb = 3;
  localparam int unsigned LineTagW = 4;
  localparam int unsigned LineW = AddrW - ByteIdxW;
  localparam int unsigned NumOpen = 2;
  localparam int unsigned QuietW = $clog2(MergeHold + 2);

  function automatic irz_pkg::irz_cfg_t formal_cfg();
    irz_pkg::irz_cfg_t cfg;
    cfg = irz_pkg::IrzTestCfg;
    cfg.NumWrPorts = 1;
    cfg.WrOutstanding = 4;
    return cfg;
  endfunction

  localparam irz_pkg::irz_cfg_t Cfg = formal_cfg();

  irz_pkg::irz_wr_beat_t                  beat           [NumClients];
  logic                  [NumClients-1:0] beat_ready;
  irz_pkg::irz_rec_req_t                  rec;
  logic                                   rec_ready;
  logic                                   rec_done;
  logic                                   rec_err;
  logic                                   rec_idle;
  logic                                   idle;
  logic                                   err_valid;
  irz_pkg::irz_err_t                      err;
  irz_pkg::axi_wr_req_t                   axi_req        [         1];
  irz_pkg::axi_wr_rsp_t                   axi_rsp        [         1];
  logic                                   rec_valid;

  // slave side
  logic                                   aw_fire;
  logic                                   w_fire;
  logic                                   b_fire;
  logic                  [   NumOpen-1:0] open_valid_q;
  logic                  [     LineW-1:0] open_line_q    [   NumOpen];
  logic                  [           1:0] open_len_q     [   NumOpen];
  logic                  [           1:0] w_beat_q;
  logic                  [           2:0] b_owed_q;
  logic                  [           3:0] b_data_q;
  logic                  [           3:0] b_data_d;
  logic                  [           2:0] w_wait_q;
  logic                                   open_push;
  logic                                   open_pop;
  logic                  [     LineW-1:0] w_line;
  logic                  [           1:0] w_tag;
  logic                                   w_rec;
  logic                  [           1:0] first_tag_q;
  irz_pkg::irz_region_t                   w_region;
  logic                                   w_above_base;
  logic                                   w_at_base;
  logic                                   w_below_limit;
  logic                                   w_at_limit;

  // committed beats not yet covered by a taken aw, committed data beats not yet sent, and cycles
  // since the last commit
  logic                                   commit;
  logic                                   commit_rec;
  logic                  [           1:0] commit_len;
  logic                  [           3:0] pending_q;
  logic                  [           3:0] data_owed_q;
  logic                  [    QuietW-1:0] quiet_q;

  // each client's burst in progress, so its later beats carry the region and line of its first beat
  logic                  [           1:0] client_index_q [NumClients];
  logic                  [           1:0] client_len_q   [NumClients];
  logic                  [           1:0] client_region_q[NumClients];
  logic                  [  LineTagW-1:0] client_line_q  [NumClients];

  always_comb begin
    rec = '0;
    rec.addr = rec_addr_i;
    rec.data[RecBit] = 1'b1;
    rec.data[LineTagLsb+:LineTagW] = rec_addr_i[ByteIdxW+:LineTagW];
    rec_valid = Records && rec_valid_i;
    for (int c = 0; c < NumClients; c++) begin
      beat[c] = '0;
      beat[c].addr = beat_addr_i[c];
      beat[c].len = beat_len_i[c];
      beat[c].region = irz_pkg::irz_region_e'(beat_region_i[c]);
      if (client_index_q[c] == '0) begin
        beat[c].data[1:0] = beat_region_i[c];
        beat[c].data[LineTagLsb+:LineTagW] = beat_addr_i[c][ByteIdxW+:LineTagW];
      end else begin
        beat[c].data[1:0] = client_region_q[c];
        beat[c].data[LineTagLsb+:LineTagW] = client_line_q[c] + LineTagW'(client_index_q[c]);
      end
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
      .WOutDepth   (WOutDepth),
      .MergeHold   (MergeHold)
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
      .rec_valid_i (rec_valid),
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
  assign w_line = open_line_q[0] + LineW'(w_beat_q);
  assign w_tag = axi_req[0].w.data[1:0];
  assign w_rec = axi_req[0].w.data[RecBit];
  assign commit_rec = u_dut.gen_port[0].u_port.s2_q.rec;
  assign commit = u_dut.gen_port[0].u_port.commit;
  assign commit_len = u_dut.gen_port[0].u_port.s2_q.len;

  always_comb begin
    w_region = '0;
    for (int r = 0; r < irz_pkg::NumRegions; r++) begin
      if (w_tag == 2'(r)) begin
        w_region = region_i[r];
      end
    end
  end

  always_comb begin
    b_data_d = b_fire ? b_data_q >> 1 : b_data_q;
    if (open_pop && !w_rec) begin
      b_data_d[2'(b_owed_q-3'(b_fire))] = 1'b1;
    end
  end

  for (genvar c = 0; c < NumClients; c++) begin : gen_client
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        client_index_q[c]  <= '0;
        client_len_q[c]    <= '0;
        client_region_q[c] <= '0;
        client_line_q[c] <= '0;
      end else if (kill_i) begin
        client_index_q[c] <= '0;
      end else if (beat_valid_i[c] && beat_ready[c]) begin
        if (client_index_q[c] == '0) begin
          client_index_q[c]  <= (beat_len_i[c] == '0) ? 2'd0 : 2'd1;
          client_len_q[c]    <= beat_len_i[c];
          client_region_q[c] <= beat_region_i[c];
          client_line_q[c] <= beat_addr_i[c][ByteIdxW+:LineTagW];
        end else begin
          client_index_q[c] <= (client_index_q[c] == client_len_q[c]) ? 2'd0 : client_index_q[c] + 2'd1;
        end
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
      first_tag_q <= '0;
      b_owed_q <= '0;
      b_data_q <= '0;
      w_wait_q <= '0;
      pending_q <= '0;
      data_owed_q <= '0;
      quiet_q <= '0;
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
        if (w_beat_q == '0) begin
          first_tag_q <= w_tag;
        end
      end

      // b owed in order, with a flag for each data burst
      b_owed_q <= b_owed_q + 3'(open_pop) - 3'(b_fire);
      b_data_q <= b_data_d;

      pending_q <= pending_q + (commit ? 4'(commit_len) + 4'd1 : 4'd0) -
          (aw_fire ? 4'(axi_req[0].aw.len[1:0]) + 4'd1 : 4'd0);
      data_owed_q <= data_owed_q + ((commit && !commit_rec) ? 4'(commit_len) + 4'd1 : 4'd0) -
          4'(w_fire && !w_rec);
      if (commit) begin
        quiet_q <= '0;
      end else if (quiet_q != '1) begin
        quiet_q <= quiet_q + 1'b1;
      end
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

      // every aw is one aligned incr burst inside a granule, and covers only committed beats
      if (axi_req[0].aw_valid) begin
        assert (axi_req[0].aw.addr[ByteIdxW-1:0] == '0);
        assert (axi_req[0].aw.len[7:2] == '0);
        assert ({1'b0, axi_req[0].aw.addr[ByteIdxW+:2]} + {1'b0, axi_req[0].aw.len[1:0]} <= 3'd3);
        assert (axi_req[0].aw.size == irz_pkg::AxiSize64B);
        assert (axi_req[0].aw.burst == irz_pkg::AxiBurstIncr);
      end
      if (aw_fire) begin
        assert (4'(axi_req[0].aw.len[1:0]) < pending_q);
      end

      // an open burst closes within MergeHold cycles of its last commit, so its aw is presented
      if (pending_q != '0 && quiet_q >= QuietW'(MergeHold)) begin
        assert (axi_req[0].aw_valid);
      end

      // wlast ends each burst on beat awlen; a record is a burst of its own, and every data beat
      // is of the aw's region, which is valid, with the watched byte inside it when strobed
      if (w_fire) begin
        assert (axi_req[0].w.last == (w_beat_q == open_len_q[0]));
        assert (axi_req[0].w.data[LineTagLsb+:LineTagW] == w_line[LineTagW-1:0]);
        if (w_rec) begin
          assert (open_len_q[0] == '0);
        end else begin
          if (w_beat_q != '0) begin
            assert (w_tag == first_tag_q);
          end
          assert (w_region.valid);
          assert (data_owed_q != '0);
          if (CheckStrobes && axi_req[0].w.strb[watch_byte_i]) begin
            assert (w_above_base || (w_at_base && (watch_byte_i >= w_region.base[ByteIdxW-1:0])));
            assert (w_below_limit || (w_at_limit && (watch_byte_i <= w_region.limit[ByteIdxW-1:0])));
          end
        end
      end

      // no w beat comes before its aw is queued, every taken aw gets its w beats, and idle means
      // every committed data beat is sent and has its b response
      if (axi_req[0].w_valid) begin
        assert (axi_req[0].aw_valid || open_valid_q[0]);
      end
      assert (w_wait_q < 3'(WBound));
      if (idle) begin
        assert (data_owed_q == '0 && b_data_q == '0);
      end
    end else begin
      assert (beat_ready == '0 && !rec_ready && !axi_req[0].aw_valid && !axi_req[0].w_valid);
    end
  end

  // a record is aligned to its 32 bytes
  always_comb begin
    if (rst_ni && rec_valid) begin
      assume (rec_addr_i[ByteIdxW-2:0] == '0);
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
  // staging buffer, the aw queue and the w queue full, each queue used past its wrap, and merges
  logic       w_push;
  logic [2:0] w_count_q;
  logic [1:0] aw_count_q;
  logic [1:0] w_push_count_q;
  logic       close;
  logic       merge;
  logic [1:0] joined_q;

  assign w_push = u_dut.gen_port[0].u_port.read_pending_q;
  assign close  = u_dut.gen_port[0].u_port.close;
  assign merge  = u_dut.gen_port[0].u_port.merge;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      w_count_q <= '0;
      aw_count_q <= '0;
      w_push_count_q <= '0;
      joined_q <= '0;
    end else begin
      if (close) begin
        joined_q <= '0;
      end else if (merge) begin
        joined_q <= joined_q + 2'd1;
      end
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

      // axi bursts of two and of three client bursts, a burst closed by the hold, and a record
      cover (close && (joined_q + 2'(merge) == 2'd1));
      cover (close && (joined_q + 2'(merge) == 2'd2));
      cover (u_dut.gen_port[0].u_port.hold_over);
      cover (w_fire && w_rec);
    end
  end
`endif

endmodule
