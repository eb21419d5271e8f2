rtl/arith/irz_fma_core.sv
rtl/arith/irz_fma_fp32.sv
rtl/arith/irz_fma_fp64.sv
rtl/spmv/irz_scale_int8.sv
rtl/spmv/irz_scale_lanes.sv
rtl/spmv/irz_spmv_scale.sv
rtl/spmv/irz_spmv_ywrite.sv
rtl/spmm/irz_spmm_out_read_c_walk.sv
rtl/spmm/irz_spmm_out_read_c_row.sv
rtl/spmm/irz_spmm_out_read_c.sv
rtl/spmm/irz_spmm_out_pack_row.sv
rtl/spmm/irz_spmm_out_pack_send.sv
rtl/spmm/irz_spmm_out_pack.sv
rtl/spmm/irz_spmm_out.sv
rtl/spmv/irz_scale.sv
