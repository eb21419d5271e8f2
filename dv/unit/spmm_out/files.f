-f rtl/spmv/irz_scale.f
dv/unit/spmm_out/spmm_out_tb.sv
