-f rtl/spgemm/irz_gemm_merge.f
dv/unit/gemm_merge/gemm_merge_tb.sv
