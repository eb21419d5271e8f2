// write client sink that applies strobes to the memory image
module spmv_tb_wr (
    input  logic                  clk_i,
    input  logic                  rst_ni,
    input  logic                  kill_i,
    input  irz_pkg::axi_addr_t    region_base_i,
    input  irz_pkg::axi_addr_t    region_limit_i,
    input  logic                  valid_i,
    output logic                  ready_o,
    input  irz_pkg::irz_wr_beat_t beat_i,
    output int unsigned           beats_o
);

  import irz_pkg::*;
  import spmv_tb_pkg::*;

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ready_o <= 1'b0;
      beats_o <= 0;
    end else begin
      if (valid_i && ready_o && !kill_i) begin
        if (beat_i.region != RegionOut0 || beat_i.len != 0 || !beat_i.last || beat_i.addr[5:0] != 0) begin
          $fatal(1, "y write %h with bad burst fields", beat_i.addr);
        end
        for (int b = 0; b < 64; b++) begin
          if (beat_i.strb[b] && ((beat_i.addr + b < region_base_i) ||
                                 (beat_i.addr + b > region_limit_i))) begin
            $fatal(1, "y write strobes byte %h outside the region", beat_i.addr + b);
          end
        end
        mem_write(beat_i.addr, beat_i.data, beat_i.strb);
        beats_o <= beats_o + 1;
      end
      ready_o <= (($urandom % 100) >= tb_wr_stall);
    end
  end

endmodule
