// behavioral spmv form of the block array, exact for integer-valued data
module spmv_tb_array #(
    parameter irz_pkg::irz_cfg_t Cfg = irz_pkg::IrzDefaultCfg
) (
    input  logic                                           clk_i,
    input  logic                                           rst_ni,
    input  logic                                           kill_i,
    input  irz_pkg::irz_dtype_e                            dtype_i,
    input  logic                    [    Cfg.NumUnits-1:0] valid_i,
    output logic                    [    Cfg.NumUnits-1:0] ready_o,
    input  irz_pkg::irz_spmv_prod_t                        prod_i     [Cfg.NumUnits],
    input  logic                    [irz_pkg::RawVecW-1:0] sum_i      [Cfg.NumUnits],
    output logic                    [    Cfg.NumUnits-1:0] res_valid_o,
    output irz_pkg::irz_spmv_sum_t                         res_o      [Cfg.NumUnits]
);

  import irz_pkg::*;
  import spmv_tb_pkg::*;

  localparam int unsigned ResExtra = 10;

  typedef struct {
    irz_spmv_prod_t prod;
    longint unsigned sample;
  } pending_t;

  typedef struct {
    irz_spmv_sum_t   res;
    longint unsigned due;
  } result_t;

  function automatic logic [RawVecW-1:0] step(irz_dtype_e t, irz_spmv_prod_t p,
                                              logic [RawVecW-1:0] sum);
    logic [RawVecW-1:0] out;
    int unsigned e;
    int unsigned o;
    e   = elem_bytes_in(t);
    o   = elem_bytes_out(t);
    out = sum;
    for (int i = 0; i < 4; i++) begin
      if (p.rmask[i]) begin
        if (t == TypeInt8) begin
          logic [31:0] s;
          s = sum[32*i+:32];
          for (int kk = 0; kk < 4; kk++) begin
            if (p.kmask[kk]) begin
              s = s + 32'($signed(p.a[8*(4*i+kk)+:8]) * $signed(p.x[8*kk+:8]));
            end
          end
          out[32*i+:32] = s;
        end else begin
          real s;
          s = decode_out(t, 64'(sum[8*o*i+:64]) & ((o == 8) ? '1 : 64'hFFFF_FFFF));
          for (int kk = 0; kk < 4; kk++) begin
            if (p.kmask[kk]) begin
              s = decode_in(t, 64'(p.a[8*e*(4*i+kk)+:64])) * decode_in(t, 64'(p.x[8*e*kk+:64])) + s;
            end
          end
          if (o == 8) begin
            out[64*i+:64] = encode_out(t, s);
          end else begin
            out[32*i+:32] = 32'(encode_out(t, s));
          end
        end
      end
    end
    return out;
  endfunction

  for (genvar u = 0; u < Cfg.NumUnits; u++) begin : gen_unit
    pending_t    pending[$];
    result_t     results[$];
    int unsigned hold;

    always @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        pending.delete();
        results.delete();
        hold = 0;
        ready_o[u] <= 1'b0;
        res_valid_o[u] <= 1'b0;
        res_o[u] <= '0;
      end else if (kill_i) begin
        pending.delete();
        results.delete();
        hold = 0;
        ready_o[u] <= 1'b0;
        res_valid_o[u] <= 1'b0;
      end else begin
        int unsigned sum_delay;
        sum_delay = (dtype_i == TypeFp64) ? Fp64MulStages : Fp32MulStages;
        if (valid_i[u] && ready_o[u]) begin
          pending_t p;
          p.prod   = prod_i[u];
          p.sample = tb_cycle + sum_delay;
          pending.push_back(p);
          hold = (dtype_i == TypeFp64) ? 3 : 0;
        end else if (hold != 0) begin
          hold--;
        end
        if ((pending.size() != 0) && (pending[0].sample == tb_cycle)) begin
          result_t r;
          r.res.sum = step(dtype_i, pending[0].prod, sum_i[u]);
          r.res.ctx = pending[0].prod.ctx;
          r.due = tb_cycle + ResExtra;
          results.push_back(r);
          void'(pending.pop_front());
        end
        if ((pending.size() != 0) && (pending[0].sample < tb_cycle)) begin
          $fatal(1, "array model lost a sum sample");
        end
        ready_o[u] <= (hold == 0) && (($urandom % 100) >= tb_array_stall);
        if ((results.size() != 0) && (results[0].due <= tb_cycle)) begin
          res_valid_o[u] <= 1'b1;
          res_o[u] <= results[0].res;
          void'(results.pop_front());
        end else begin
          res_valid_o[u] <= 1'b0;
        end
      end
    end
  end

endmodule
