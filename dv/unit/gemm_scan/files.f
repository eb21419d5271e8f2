-f rtl/spmv/irz_meta_fetch.f
dv/unit/gemm_scan/gemm_scan_tb_pkg.sv
dv/unit/gemm_scan/gemm_scan_tb_rd.sv
dv/unit/gemm_scan/gemm_scan_tb.sv
