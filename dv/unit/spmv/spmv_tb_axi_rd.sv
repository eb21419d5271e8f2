// axi read port with random latency, id reordering and stalls, served from the memory image
module spmv_tb_axi_rd #(
    parameter int unsigned NumIds = 128
) (
    input  logic                 clk_i,
    input  logic                 rst_ni,
    input  irz_pkg::axi_rd_req_t axi_req_i,
    output irz_pkg::axi_rd_rsp_t axi_rsp_o
);

  import irz_pkg::*;
  import spmv_tb_pkg::*;

  typedef struct {
    axi_id_t         id;
    axi_addr_t       addr;
    int unsigned     len;
    int unsigned     sent;
    longint unsigned due;
  } burst_t;

  burst_t pending    [$];
  int     current;
  logic   ar_ready_q;
  logic   r_valid_q;
  axi_r_t r_q;
  int     r_index_q;

  assign axi_rsp_o.ar_ready = ar_ready_q;
  assign axi_rsp_o.r_valid = r_valid_q;
  assign axi_rsp_o.r = r_q;

  // a burst in progress continues three times in four, otherwise the oldest due burst goes
  // first, with a random one mixed in to reorder ids
  function automatic int pick_beat();
    int eligible[$];
    int oldest;
    if ((current >= 0) && ($urandom_range(3) != 0)) begin
      return current;
    end
    for (int i = 0; i < pending.size(); i++) begin
      if (pending[i].due <= tb_cycle) begin
        eligible.push_back(i);
      end
    end
    if (eligible.size() == 0) begin
      return -1;
    end
    if ($urandom_range(3) == 0) begin
      return eligible[$urandom_range(eligible.size()-1)];
    end
    oldest = eligible[0];
    foreach (eligible[k]) begin
      if (pending[eligible[k]].due < pending[oldest].due) oldest = eligible[k];
    end
    return oldest;
  endfunction

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pending.delete();
      current = -1;
      ar_ready_q <= 1'b0;
      r_valid_q <= 1'b0;
      r_q <= '0;
      r_index_q <= -1;
    end else begin
      // address channel
      if (axi_req_i.ar_valid && ar_ready_q) begin
        burst_t b;
        foreach (pending[i]) begin
          if (pending[i].id == axi_req_i.ar.id) begin
            $fatal(1, "axi model: id %0d issued twice while outstanding", axi_req_i.ar.id);
          end
        end
        if ((int'(axi_req_i.ar.id) >= NumIds) || (axi_req_i.ar.len > 3) ||
            (axi_req_i.ar.addr[5:0] != 0) ||
            (int'(axi_req_i.ar.addr[7:6]) + int'(axi_req_i.ar.len) > 3)) begin
          $fatal(1, "axi model: bad AR %p", axi_req_i.ar);
        end
        b.id   = axi_req_i.ar.id;
        b.addr = axi_req_i.ar.addr;
        b.len  = int'(axi_req_i.ar.len);
        b.sent = 0;
        b.due  = tb_cycle + rand_range(tb_lat_min, tb_lat_max);
        pending.push_back(b);
      end
      ar_ready_q <= ($urandom % 100) >= tb_req_stall;

      // data channel
      if (r_valid_q && axi_req_i.r_ready) begin
        pending[r_index_q].sent++;
        current = r_index_q;
        if (r_q.last) begin
          pending.delete(r_index_q);
          current = -1;
        end
      end
      if (!(r_valid_q && !axi_req_i.r_ready)) begin
        int i;
        r_valid_q <= 1'b0;
        i = pick_beat();
        if ((i >= 0) && (($urandom % 100) >= tb_rsp_stall)) begin
          axi_r_t r;
          r = '0;
          r.id = pending[i].id;
          r.data = mem_read(pending[i].addr + 64'(pending[i].sent * BeatBytes));
          r.last = (pending[i].sent == pending[i].len);
          r.resp = AxiRespOkay;
          r_q <= r;
          r_valid_q <= 1'b1;
          r_index_q <= i;
        end
      end
    end
  end

endmodule
