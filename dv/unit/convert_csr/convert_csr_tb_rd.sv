// in-order read client channel with random latency, stalls and one error burst
module convert_csr_tb_rd (
    input  logic                 clk_i,
    input  logic                 rst_ni,
    input  logic                 kill_i,
    input  logic                 req_valid_i,
    output logic                 req_ready_o,
    input  irz_pkg::irz_rd_req_t req_i,
    output logic                 rsp_valid_o,
    input  logic                 rsp_ready_i,
    output irz_pkg::irz_rd_rsp_t rsp_o
);

  import irz_pkg::*;
  import convert_csr_tb_pkg::*;

  typedef struct {
    axi_addr_t       addr;
    int unsigned     beats;
    longint unsigned due;
    bit              err;
  } burst_t;

  burst_t          queue    [$];
  int unsigned     beat_q;
  longint unsigned last_due;

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      queue.delete();
      beat_q   = 0;
      last_due = 0;
      req_ready_o <= 1'b0;
      rsp_valid_o <= 1'b0;
      rsp_o <= '0;
    end else begin
      if (kill_i) begin
        queue.delete();
        beat_q = 0;
      end else begin
        if (rsp_valid_o && rsp_ready_i) begin
          beat_q++;
          if (beat_q == queue[0].beats) begin
            void'(queue.pop_front());
            beat_q = 0;
          end
        end
        if (req_valid_i && req_ready_o) begin
          burst_t b;
          if ((req_i.addr[5:0] != 0) || (int'(req_i.addr[7:6]) + int'(req_i.len) > 3)) begin
            fail($sformatf("read request %h len %0d leaves its granule", req_i.addr, req_i.len));
          end
          b.addr  = req_i.addr;
          b.beats = int'(req_i.len) + 1;
          b.due   = tb_cycle + rand_range(tb_lat_min, tb_lat_max);
          b.err   = 1'b0;
          for (int unsigned n = 0; n < b.beats; n++) begin
            longint unsigned beat;
            beat = longint'(req_i.addr) + 64 * n;
            if (!beat_readable(beat)) fail($sformatf("read of beat %h outside the source", beat));
            if (err_armed && beat == err_beat) b.err = 1'b1;
          end
          queue.push_back(b);
        end
      end

      req_ready_o <= (queue.size() < tb_max_bursts) && !chance(tb_req_stall);
      if (!kill_i && (queue.size() != 0) && (queue[0].due <= tb_cycle) && !chance(
              tb_rsp_stall
          )) begin
        rsp_valid_o <= 1'b1;
        rsp_o.data  <= mem_read(queue[0].addr + 64 * beat_q);
        rsp_o.last  <= (beat_q + 1 == queue[0].beats);
        rsp_o.err   <= queue[0].err;
        if (queue[0].err) err_sent = 1'b1;
      end else begin
        rsp_valid_o <= 1'b0;
      end
    end
  end

  // a beat that is offered stays until taken
  property p_rsp_taken;
    @(posedge clk_i) disable iff (!rst_ni || kill_i) rsp_valid_o |-> rsp_ready_i;
  endproperty
  assert property (p_rsp_taken);

endmodule
