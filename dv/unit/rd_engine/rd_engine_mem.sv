module rd_engine_mem #(
    parameter int unsigned NumIds = 16
) (
    input  logic                 clk,
    input  logic                 rst_n,
    input  logic                 enable,
    input  irz_pkg::axi_rd_req_t axi_req,
    output irz_pkg::axi_rd_rsp_t axi_rsp,
    output int unsigned          outstanding,
    output longint unsigned      beats,
    output longint unsigned      last_beat_cycle
);

  import irz_pkg::*;
  import rd_engine_tb_pkg::*;

  typedef struct {
    axi_id_t         id;
    axi_addr_t       addr;
    int unsigned     len;
    int unsigned     sent;
    longint unsigned due;
  } burst_t;

  burst_t          pending    [$];
  int              current;
  longint unsigned now;
  logic            ar_ready_q;
  logic            r_valid_q;
  axi_r_t          r_q;
  int              r_index_q;

  assign axi_rsp.ar_ready = ar_ready_q;
  assign axi_rsp.r_valid = r_valid_q;
  assign axi_rsp.r = r_q;
  assign outstanding = pending.size();

  function automatic int pick_beat();
    int eligible[$];
    int oldest;
    if (!tb_interleave && current >= 0) begin
      return current;
    end
    for (int i = 0; i < pending.size(); i++) begin
      if (pending[i].due <= now) begin
        eligible.push_back(i);
      end
    end
    if (eligible.size() == 0) begin
      return -1;
    end

    // mostly oldest due first, so no burst waits far past its latency, with random picks mixed in
    // to interleave beats and reorder ids.
    if (tb_interleave && $urandom_range(3) == 0) begin
      return eligible[$urandom_range(eligible.size()-1)];
    end
    oldest = eligible[0];
    foreach (eligible[k]) begin
      if (pending[eligible[k]].due < pending[oldest].due) oldest = eligible[k];
    end
    return oldest;
  endfunction

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pending.delete();
      current = -1;
      ar_ready_q <= 1'b0;
      r_valid_q <= 1'b0;
      r_q <= '0;
      r_index_q <= -1;
      now = 0;
      beats = 0;
      last_beat_cycle = 0;
    end else if (enable) begin
      now++;

      // address channel
      if (axi_req.ar_valid && ar_ready_q) begin
        burst_t b;
        for (int i = 0; i < pending.size(); i++) begin
          if (pending[i].id == axi_req.ar.id) begin
            $fatal(1, "mem: id %0d issued twice while outstanding", axi_req.ar.id);
          end
        end
        if (axi_req.ar.size != AxiSize64B || axi_req.ar.burst != AxiBurstIncr ||
            axi_req.ar.len > 3 || axi_req.ar.cache != 4'b0011 || axi_req.ar.addr[5:0] != 0 ||
            32'(axi_req.ar.addr[7:6]) + 32'(axi_req.ar.len) > 3 || axi_req.ar.id >= NumIds ||
            axi_req.ar.prot != 0 || axi_req.ar.qos != 0 || axi_req.ar.lock != 0 ||
            axi_req.ar.region != 0) begin
          $fatal(1, "mem: bad AR %p", axi_req.ar);
        end
        b.id   = axi_req.ar.id;
        b.addr = axi_req.ar.addr;
        b.len  = 32'(axi_req.ar.len);
        b.sent = 0;
        b.due  = now + longint'(tb_latency) + longint'($urandom_range(tb_jitter));
        pending.push_back(b);
        if (tb_trace)
          $display("%0d mem AR id %0d addr 0x%0h len %0d", tb_cycle, b.id, b.addr, b.len);
      end
      ar_ready_q <= ($urandom_range(99) >= tb_ar_stall);

      // data channel
      if (r_valid_q && axi_req.r_ready) begin
        int i;
        i = r_index_q;
        if (tb_trace)
          $display("%0d mem R id %0d last %0d resp %0d", tb_cycle, r_q.id, r_q.last, r_q.resp);
        beats++;
        last_beat_cycle = tb_cycle;
        pending[i].sent++;
        current = i;
        if (r_q.last) begin
          pending.delete(i);
          current = -1;
        end
      end
      if (!(r_valid_q && !axi_req.r_ready)) begin
        int i;
        r_valid_q <= 1'b0;
        i = pick_beat();
        if (i >= 0 && $urandom_range(99) >= tb_r_gap) begin
          axi_r_t r;
          err_t   e;
          e = burst_error(pending[i].addr, pending[i].len);
          r.id = pending[i].id;
          r.data = data_of(pending[i].addr + 64'(pending[i].sent * BeatBytes));
          r.last = (pending[i].sent == pending[i].len);
          r.resp = (e.hit && e.beat == pending[i].sent) ? e.resp : AxiRespOkay;
          r_q <= r;
          r_valid_q <= 1'b1;
          r_index_q <= i;
        end
      end
    end
  end

endmodule
