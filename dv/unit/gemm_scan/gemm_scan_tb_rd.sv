module gemm_scan_tb_rd #(
    parameter int unsigned Quota = 8
) (
    input  logic                 clk_i,
    input  logic                 rst_ni,
    input  logic                 kill_i,
    input  int unsigned          latency_i,
    input  int unsigned          jitter_i,
    input  int unsigned          stall_pct_i,
    input  logic                 req_valid_i,
    output logic                 req_ready_o,
    input  irz_pkg::irz_rd_req_t req_i,
    output logic                 rsp_valid_o,
    input  logic                 rsp_ready_i,
    output irz_pkg::irz_rd_rsp_t rsp_o,
    output int unsigned          reads_o
);

  typedef struct {
    longint unsigned addr;
    int unsigned     len;
    longint unsigned due;
  } burst_t;

  burst_t          bursts     [$];
  int unsigned     port_out   [4];
  longint unsigned cycle;
  longint unsigned last_due;
  int unsigned     beat_index;
  logic            stall_q;

  assign req_ready_o = rst_ni && !kill_i && !stall_q && (port_out[req_i.addr[9:8]] < Quota);

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      bursts.delete();
      foreach (port_out[p]) port_out[p] = 0;
      cycle = 0;
      last_due = 0;
      beat_index = 0;
      stall_q <= 1'b0;
      rsp_valid_o <= 1'b0;
      reads_o <= 0;
    end else begin
      cycle++;
      stall_q <= ($urandom % 100) < stall_pct_i;
      if (kill_i) begin
        bursts.delete();
        foreach (port_out[p]) port_out[p] = 0;
        beat_index = 0;
        rsp_valid_o <= 1'b0;
      end else begin
        if (req_valid_i && req_ready_o) begin
          burst_t b;
          if (req_i.addr[5:0] != 0) $fatal(1, "unaligned read %h", req_i.addr);
          if (int'(req_i.addr[7:6]) + int'(req_i.len) > 3)
            $fatal(1, "read crosses granule %h", req_i.addr);
          b.addr = req_i.addr;
          b.len  = req_i.len;
          b.due  = cycle + latency_i + ((jitter_i != 0) ? ($urandom % (jitter_i + 1)) : 0);
          if (b.due < last_due) b.due = last_due;
          last_due = b.due;
          bursts.push_back(b);
          port_out[req_i.addr[9:8]]++;
          reads_o <= reads_o + 1;
        end
        if (rsp_valid_o && rsp_ready_i) begin
          rsp_valid_o <= 1'b0;
        end
        if ((!rsp_valid_o || rsp_ready_i) && (bursts.size() != 0) && (bursts[0].due <= cycle)) begin
          longint unsigned beat_addr;
          beat_addr = bursts[0].addr + 64 * beat_index;
          for (int w = 0; w < 16; w++) begin
            rsp_o.data[32*w+:32] <= gemm_scan_tb_pkg::mem_read32(beat_addr + 4 * w);
          end
          rsp_o.err   <= 1'b0;
          rsp_o.last  <= (beat_index == bursts[0].len);
          rsp_valid_o <= 1'b1;
          if (beat_index == bursts[0].len) begin
            port_out[bursts[0].addr[9:8]]--;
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
