module irz_tb_axi_wr #(
    parameter int unsigned Port = 0
) (
    input  logic                 clk_i,
    input  logic                 rst_ni,
    input  logic                 active_i,
    input  irz_pkg::axi_wr_req_t req_i,
    output irz_pkg::axi_wr_rsp_t rsp_o,
    output logic                 data_event_o,
    output logic                 stall_o,
    output int unsigned          data_outstanding_o
);

  import irz_pkg::*;
  import irz_tb_pkg::*;

  localparam int unsigned MaxBursts = 128;
  localparam axi_strb_t RecordLow = {32'd0, 32'hFFFF_FFFF};
  localparam axi_strb_t RecordHigh = {32'hFFFF_FFFF, 32'd0};

  typedef struct {
    axi_id_t         id;
    addr_t           addr;
    int unsigned     len;
    int unsigned     beat;
    logic [1:0]      resp;
    bit              record;
    longint unsigned due;
  } burst_t;

  burst_t writes[$];
  burst_t responses[$];
  int current;
  int unsigned eligible[$];
  logic b_record_q;
  rng_t rng;

  initial rng = new(200 + Port);

  // completion bound monitor taps
  assign stall_o = (req_i.aw_valid && !rsp_o.aw_ready) || (req_i.w_valid && !rsp_o.w_ready);
  assign data_event_o = rsp_o.b_valid && req_i.b_ready && !b_record_q;

  function automatic void collect_eligible();
    bit seen[RdIdCount];
    eligible.delete();
    foreach (responses[i]) begin
      if (!seen[responses[i].id]) begin
        seen[responses[i].id] = 1'b1;
        if (responses[i].due <= cycle) eligible.push_back(i);
      end
    end
  endfunction

  function automatic int unsigned data_bursts();
    int unsigned count = 0;
    foreach (writes[i]) if (!writes[i].record) count++;
    foreach (responses[i]) if (!responses[i].record) count++;
    return count;
  endfunction

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      writes.delete();
      responses.delete();
      current = -1;
      wr_hold_end[Port] = 0;
      b_record_q <= 1'b0;
      data_outstanding_o <= 0;
      rsp_o <= '0;
    end else begin
      automatic axi_wr_rsp_t next = rsp_o;

      // address handshake
      if (req_i.aw_valid && rsp_o.aw_ready) begin
        burst_t burst;
        burst.id = req_i.aw.id;
        burst.addr = req_i.aw.addr;
        burst.len = int'(req_i.aw.len);
        burst.beat = 0;
        burst.record = is_record_addr(req_i.aw.addr);
        burst.resp = wr_response(req_i.aw.addr, burst.len + 1);
        burst.due = 0;
        if (burst.record && burst.len != 0) begin
          fail($sformatf(
               "wr port %0d: record burst at %h has %0d beats", Port, burst.addr, burst.len + 1));
        end
        if (burst.record && burst.resp != AxiRespOkay) record_error_seen[burst.addr] = 1'b1;
        if (burst.record && record_queue(burst.addr) >= 0) begin
          record_aw_cycle[record_queue(burst.addr)] = cycle;
        end
        if (!burst.record) begin
          wr_requests[Port]++;
          if (wr_aw_watch[Port] == 0) wr_aw_watch[Port] = cycle;
          if (wr_hold_armed[Port] != 0) begin
            wr_hold_end[Port] = cycle + longint'(wr_hold_armed[Port]);
            wr_hold_armed[Port] = 0;
          end
        end
        writes.push_back(burst);
      end

      // data handshake, beats belong to the oldest burst with beats left
      if (req_i.w_valid && rsp_o.w_ready) begin
        automatic addr_t beat_addr = writes[0].addr + addr_t'(64 * writes[0].beat);
        automatic bit last = writes[0].beat == writes[0].len;
        if (req_i.w.last != last) begin
          fail($sformatf(
               "wr port %0d: WLAST %0d on beat %0d of burst at %h len %0d",
               Port,
               req_i.w.last,
               writes[0].beat,
               writes[0].addr,
               writes[0].len
               ));
        end
        if (writes[0].record && req_i.w.strb != RecordLow && req_i.w.strb != RecordHigh) begin
          fail($sformatf(
               "wr port %0d: record beat at %h has WSTRB %h", Port, beat_addr, req_i.w.strb));
        end
        mem_write(beat_addr, req_i.w.data, req_i.w.strb);
        if (writes[0].record) begin
          record_w_cycle[beat_addr+((req_i.w.strb==RecordHigh)?addr_t'(32) : addr_t'(0))] = cycle;
        end
        if (!writes[0].record && wr_watch.exists(beat_addr)) wr_watch[beat_addr] = cycle;
        if (last) begin
          automatic burst_t done = writes.pop_front();
          done.due = cycle + longint'(wr_latency) + longint'(rng.below(wr_jitter + 1));
          responses.push_back(done);
        end else begin
          writes[0].beat++;
        end
      end

      // response handshake
      if (rsp_o.b_valid && req_i.b_ready) begin
        if (responses[current].record) record_b_cycle[responses[current].addr] = cycle;
        responses.delete(current);
        current = -1;
      end

      // next response
      if (!rsp_o.b_valid || req_i.b_ready) begin
        next.b_valid = 1'b0;
        if (!rng.chance(wr_stall)) begin
          collect_eligible();
          if (eligible.size() != 0) begin
            current = eligible[rng.below(eligible.size())];
            next.b_valid = 1'b1;
            next.b.id = responses[current].id;
            next.b.resp = responses[current].resp;
            b_record_q <= responses[current].record;
          end
        end
      end

      next.aw_ready = !rng.chance(wr_stall) && writes.size() + responses.size() < MaxBursts &&
          cycle >= wr_hold_end[Port];
      next.w_ready = !rng.chance(wr_stall) && writes.size() != 0 && cycle >= wr_hold_end[Port];
      rsp_o <= next;
      data_outstanding_o <= data_bursts();
    end
  end

`ifndef SYNTHESIS
  // address channel rules
  aw_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    req_i.aw_valid && !rsp_o.aw_ready |=> req_i.aw_valid && $stable(
      req_i.aw
  ))
  else fail($sformatf("wr port %0d: AW changed or dropped while stalled", Port));

  w_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    req_i.w_valid && !rsp_o.w_ready |=> req_i.w_valid && $stable(
      req_i.w
  ))
  else fail($sformatf("wr port %0d: W changed or dropped while stalled", Port));

  aw_len :
  assert property (@(posedge clk_i) disable iff (!rst_ni) req_i.aw_valid |-> req_i.aw.len <= 8'd3)
  else fail($sformatf("wr port %0d: AWLEN %0d above 3", Port, req_i.aw.len));

  aw_size_burst :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    req_i.aw_valid |-> req_i.aw.size == AxiSize64B && req_i.aw.burst == AxiBurstIncr)
  else fail($sformatf("wr port %0d: AWSIZE %0d AWBURST %0d", Port, req_i.aw.size, req_i.aw.burst));

  aw_attributes :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    req_i.aw_valid |-> req_i.aw.cache == 4'b0011 && req_i.aw.prot == '0 &&
                       req_i.aw.qos == '0 && req_i.aw.region == '0 && !req_i.aw.lock)
  else
    fail($sformatf(
         "wr port %0d: AW attributes cache %b prot %b qos %h region %h lock %b",
         Port,
         req_i.aw.cache,
         req_i.aw.prot,
         req_i.aw.qos,
         req_i.aw.region,
         req_i.aw.lock
         ));

  aw_aligned :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    req_i.aw_valid |-> req_i.aw.addr[5:0] == 6'd0)
  else fail($sformatf("wr port %0d: AWADDR %h not 64-byte aligned", Port, req_i.aw.addr));

  aw_granule :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    req_i.aw_valid |-> 3'(req_i.aw.addr[7:6]) + 3'(req_i.aw.len[1:0]) <= 3'd3)
  else
    fail($sformatf(
         "wr port %0d: burst at %h len %0d crosses 256 bytes", Port, req_i.aw.addr, req_i.aw.len));

  aw_port :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    req_i.aw_valid |-> req_i.aw.addr[8] == 1'(Port))
  else
    fail($sformatf(
         "wr port %0d: AWADDR %h belongs to port %0d", Port, req_i.aw.addr, req_i.aw.addr[8]));

  b_always_ready :
  assert property (@(posedge clk_i) disable iff (!rst_ni) active_i |-> req_i.b_ready)
  else fail($sformatf("wr port %0d: BREADY low out of reset", Port));

  w_known :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !$isunknown(
      req_i.aw_valid
  ) && !$isunknown(
      req_i.w_valid
  ))
  else fail($sformatf("wr port %0d: AWVALID or WVALID unknown", Port));
`endif

endmodule
