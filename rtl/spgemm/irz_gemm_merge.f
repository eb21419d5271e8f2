rtl/spgemm/irz_gemm_merge_load.sv
rtl/spgemm/irz_gemm_merge_rows.sv
rtl/spgemm/irz_gemm_merge_emit.sv
rtl/spgemm/irz_gemm_merge_core.sv
rtl/spgemm/irz_gemm_merge_out.sv
rtl/spgemm/irz_gemm_merge_walk.sv
rtl/spgemm/irz_gemm_merge.sv
