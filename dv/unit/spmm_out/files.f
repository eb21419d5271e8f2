-f rtl/spmm/irz_spmm_out.f
dv/unit/spmm_out/spmm_out_tb.sv
