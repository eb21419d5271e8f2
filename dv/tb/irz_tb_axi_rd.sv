module irz_tb_axi_rd #(
    parameter int unsigned Port = 0
) (
    input  logic                 clk_i,
    input  logic                 rst_ni,
    input  logic                 active_i,
    input  irz_pkg::axi_rd_req_t req_i,
    output irz_pkg::axi_rd_rsp_t rsp_o,
    output logic                 data_event_o
);

  import irz_pkg::*;
  import irz_tb_pkg::*;

  typedef struct {
    axi_id_t         id;
    addr_t           addr;
    int unsigned     len;
    int unsigned     beat;
    longint unsigned due;
  } burst_t;

  localparam longint unsigned ReuseGap = 3;

  burst_t bursts[$];
  bit id_busy[RdIdCount];
  bit id_done[RdIdCount];
  longint unsigned id_done_edge[RdIdCount];
  longint unsigned edges;
  bit ar_waiting;
  int current;
  int unsigned eligible[$];
  rng_t rng;

  initial rng = new(100 + Port);

  assign data_event_o = rsp_o.r_valid && req_i.r_ready;

  // oldest burst per id that is due
  function automatic void collect_eligible();
    bit seen[RdIdCount];
    eligible.delete();
    foreach (bursts[i]) begin
      if (!seen[bursts[i].id]) begin
        seen[bursts[i].id] = 1'b1;
        if (bursts[i].due <= cycle) eligible.push_back(i);
      end
    end
  endfunction

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      bursts.delete();
      foreach (id_busy[i]) id_busy[i] = 1'b0;
      foreach (id_done[i]) id_done[i] = 1'b0;
      edges = 0;
      ar_waiting = 1'b0;
      current = -1;
      rsp_o <= '0;
    end else begin
      automatic axi_rd_rsp_t next = rsp_o;
      edges++;

      // id reuse, checked in the first cycle of ARVALID because the AR is issued there
      if (req_i.ar_valid && !ar_waiting) begin
        automatic axi_id_t id = req_i.ar.id;
        if (id_busy[id]) begin
          fail($sformatf(
               "rd port %0d: ARID %0d issued while its burst is outstanding (addr %h)",
               Port,
               id,
               req_i.ar.addr
               ));
        end
        if (id_done[id]) begin
          automatic longint unsigned gap = edges - id_done_edge[id];
          if (gap < ReuseGap) begin
            fail($sformatf(
                 "rd port %0d: ARID %0d issued %0d cycles after its RLAST at cycle %0d (addr %h)",
                 Port,
                 id,
                 gap,
                 cycle - gap,
                 req_i.ar.addr
                 ));
          end
          if (gap < rd_reuse_gap_min[Port]) rd_reuse_gap_min[Port] = gap;
        end
      end
      ar_waiting = req_i.ar_valid && !rsp_o.ar_ready;

      // address handshake
      if (req_i.ar_valid && rsp_o.ar_ready) begin
        burst_t burst;
        if (id_busy[req_i.ar.id]) begin
          fail($sformatf(
               "rd port %0d: ARID %0d reused while outstanding (addr %h)",
               Port,
               req_i.ar.id,
               req_i.ar.addr
               ));
        end
        id_busy[req_i.ar.id] = 1'b1;
        burst.id = req_i.ar.id;
        burst.addr = req_i.ar.addr;
        burst.len = int'(req_i.ar.len);
        burst.beat = 0;
        burst.due = cycle + longint'(rd_latency) + longint'(rng.below(rd_jitter + 1));
        bursts.push_back(burst);
        rd_requests[Port]++;
        if (bursts.size() > rd_ids_peak[Port]) rd_ids_peak[Port] = bursts.size();
      end

      // data handshake
      if (rsp_o.r_valid && req_i.r_ready) begin
        automatic addr_t beat_addr = bursts[current].addr + addr_t'(64 * bursts[current].beat);
        if (rd_watch.exists(beat_addr)) rd_watch[beat_addr] = cycle;
        if (rsp_o.r.resp != AxiRespOkay) rd_error_cycle = cycle;
        if (bursts[current].beat == bursts[current].len) begin
          id_busy[bursts[current].id] = 1'b0;
          id_done[bursts[current].id] = 1'b1;
          id_done_edge[bursts[current].id] = edges;
          bursts.delete(current);
        end else begin
          bursts[current].beat++;
        end
        current = -1;
      end

      // next data beat
      if (!rsp_o.r_valid || req_i.r_ready) begin
        next.r_valid = 1'b0;
        if (!rng.chance(rd_stall)) begin
          collect_eligible();
          if (rd_interleave == 0 && eligible.size() != 0) begin
            foreach (eligible[i]) begin
              if (bursts[eligible[i]].beat != 0) current = eligible[i];
            end
          end
          if (current < 0 && eligible.size() != 0) begin
            current = eligible[rng.below(eligible.size())];
          end
          if (current >= 0) begin
            automatic addr_t beat_addr = bursts[current].addr + addr_t'(64 * bursts[current].beat);
            next.r_valid = 1'b1;
            next.r.id = bursts[current].id;
            next.r.data = mem_read(beat_addr);
            next.r.resp = rd_response(beat_addr);
            next.r.last = bursts[current].beat == bursts[current].len;
          end
        end
      end

      next.ar_ready = !rng.chance(rd_stall) && bursts.size() < RdIdCount;
      rsp_o <= next;
    end
  end

`ifndef SYNTHESIS
  // address channel rules
  ar_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    req_i.ar_valid && !rsp_o.ar_ready |=> req_i.ar_valid && $stable(
      req_i.ar
  ))
  else fail($sformatf("rd port %0d: AR changed or dropped while stalled", Port));

  ar_len :
  assert property (@(posedge clk_i) disable iff (!rst_ni) req_i.ar_valid |-> req_i.ar.len <= 8'd3)
  else fail($sformatf("rd port %0d: ARLEN %0d above 3", Port, req_i.ar.len));

  ar_size_burst :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    req_i.ar_valid |-> req_i.ar.size == AxiSize64B && req_i.ar.burst == AxiBurstIncr)
  else fail($sformatf("rd port %0d: ARSIZE %0d ARBURST %0d", Port, req_i.ar.size, req_i.ar.burst));

  ar_attributes :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    req_i.ar_valid |-> req_i.ar.cache == 4'b0011 && req_i.ar.prot == '0 &&
                       req_i.ar.qos == '0 && req_i.ar.region == '0 && !req_i.ar.lock)
  else
    fail($sformatf(
         "rd port %0d: AR attributes cache %b prot %b qos %h region %h lock %b",
         Port,
         req_i.ar.cache,
         req_i.ar.prot,
         req_i.ar.qos,
         req_i.ar.region,
         req_i.ar.lock
         ));

  ar_aligned :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    req_i.ar_valid |-> req_i.ar.addr[5:0] == 6'd0)
  else fail($sformatf("rd port %0d: ARADDR %h not 64-byte aligned", Port, req_i.ar.addr));

  ar_granule :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    req_i.ar_valid |-> 3'(req_i.ar.addr[7:6]) + 3'(req_i.ar.len[1:0]) <= 3'd3)
  else
    fail($sformatf(
         "rd port %0d: burst at %h len %0d crosses 256 bytes", Port, req_i.ar.addr, req_i.ar.len));

  ar_port :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    req_i.ar_valid |-> req_i.ar.addr[9:8] == 2'(Port))
  else
    fail($sformatf(
         "rd port %0d: ARADDR %h belongs to port %0d", Port, req_i.ar.addr, req_i.ar.addr[9:8]));

  r_always_ready :
  assert property (@(posedge clk_i) disable iff (!rst_ni) active_i |-> req_i.r_ready)
  else fail($sformatf("rd port %0d: RREADY low out of reset", Port));

  ar_known :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !$isunknown(req_i.ar_valid))
  else fail($sformatf("rd port %0d: ARVALID unknown", Port));
`endif

endmodule
