-f rtl/common.f
rtl/spmm/irz_spmm_src_breq.sv
rtl/spmm/irz_spmm_src.sv
dv/unit/spmm_src/spmm_src_env.sv
dv/unit/spmm_src/spmm_src_tb.sv
