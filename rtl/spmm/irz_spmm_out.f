rtl/arith/irz_fma_core.sv
rtl/arith/irz_fma_fp32.sv
rtl/arith/irz_fma_fp64.sv
rtl/spmm/irz_spmm_out_lanes.sv
rtl/spmm/irz_spmm_out_old.sv
rtl/spmm/irz_spmm_out_pack.sv
rtl/spmm/irz_spmm_out.sv
