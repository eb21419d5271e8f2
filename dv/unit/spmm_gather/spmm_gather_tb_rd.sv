module spmm_gather_tb_rd
  import spmm_gather_tb_pkg::*;
(
    input  logic                 clk_i,
    input  logic                 rst_ni,
    input  logic                 kill_i,
    input  int unsigned          latency_i,
    input  int unsigned          jitter_i,
    input  int unsigned          req_stall_i,
    input  int unsigned          rsp_stall_i,
    input  int unsigned          quota_i,
    input  int                   err_beat_i,
    input  geom_t                geom_i,
    input  logic                 req_valid_i,
    output logic                 req_ready_o,
    input  irz_pkg::irz_rd_req_t req_i,
    output logic                 rsp_valid_o,
    input  logic                 rsp_ready_i,
    output irz_pkg::irz_rd_rsp_t rsp_o,
    output int unsigned          bursts_o,
    output int unsigned          beats_o,
    output int unsigned          illegal_o,
    output logic                 err_sent_o,
    output int                   returned_o
);

  typedef struct {
    longint unsigned addr;
    int unsigned     len;
    longint unsigned due;
  } burst_t;

  burst_t                bursts     [$];
  int unsigned           port_out   [4];
  longint unsigned       cycle;
  longint unsigned       last_due;
  int unsigned           beat_index;
  int                    beat_count;
  logic                  stall_q;
  logic                  gap_q;
  logic            [1:0] rsp_port;

  assign req_ready_o = rst_ni && !kill_i && !stall_q && (port_out[req_i.addr[9:8]] < quota_i);

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      bursts.delete();
      foreach (port_out[p]) port_out[p] = 0;
      cycle = 0;
      last_due = 0;
      beat_index = 0;
      beat_count = 0;
      returned_o <= 0;
      stall_q <= 1'b0;
      gap_q <= 1'b0;
      rsp_valid_o <= 1'b0;
      bursts_o <= 0;
      beats_o <= 0;
      illegal_o <= 0;
      err_sent_o <= 1'b0;
    end else begin
      cycle++;
      stall_q <= ($urandom % 100) < req_stall_i;
      gap_q   <= ($urandom % 100) < rsp_stall_i;
      if (kill_i) begin
        bursts.delete();
        foreach (port_out[p]) port_out[p] = 0;
        beat_index = 0;
        rsp_valid_o <= 1'b0;
      end else begin
        if (req_valid_i && req_ready_o) begin
          burst_t b;
          if (req_i.addr[5:0] != 0) $fatal(1, "unaligned read %h", req_i.addr);
          if (int'(req_i.addr[7:6]) + int'(req_i.len) > 3) begin
            $fatal(1, "read crosses a granule: %h", req_i.addr);
          end
          for (int unsigned i = 0; i <= req_i.len; i++) begin
            if (!beat_legal(geom_i, req_i.addr + 64 * i)) begin
              $display("ERROR beat %h holds no element of B", req_i.addr + 64 * i);
              illegal_o <= illegal_o + 1;
            end
          end
          b.addr = req_i.addr;
          b.len  = req_i.len;
          b.due  = cycle + latency_i + ((jitter_i != 0) ? ($urandom % (jitter_i + 1)) : 0);
          if (b.due < last_due) b.due = last_due;
          last_due = b.due;
          bursts.push_back(b);
          port_out[req_i.addr[9:8]]++;
          bursts_o <= bursts_o + 1;
          beats_o  <= beats_o + req_i.len + 1;
        end
        // an id is held until the client takes the last beat of its burst
        if (rsp_valid_o && rsp_ready_i) begin
          rsp_valid_o <= 1'b0;
          if (rsp_o.last) port_out[rsp_port]--;
        end
        if ((!rsp_valid_o || rsp_ready_i) && !gap_q && (bursts.size() != 0) &&
            (bursts[0].due <= cycle)) begin
          longint unsigned beat_addr;
          beat_addr = bursts[0].addr + 64 * beat_index;
          if (beat_count == err_beat_i) begin
            rsp_o.data <= {64{8'hee}};
            rsp_o.err  <= 1'b1;
            err_sent_o <= 1'b1;
          end else begin
            for (int i = 0; i < 64; i++) rsp_o.data[8*i+:8] <= mem_byte(beat_addr + i);
            rsp_o.err <= 1'b0;
          end
          beat_count++;
          returned_o  <= beat_count;
          rsp_o.last  <= (beat_index == bursts[0].len);
          rsp_valid_o <= 1'b1;
          rsp_port = bursts[0].addr[9:8];
          if (beat_index == bursts[0].len) begin
            void'(bursts.pop_front());
            beat_index = 0;
          end else begin
            beat_index++;
          end
        end
      end
    end
  end

endmodule
