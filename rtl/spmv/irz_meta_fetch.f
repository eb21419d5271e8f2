rtl/spmv/irz_meta_rowptr.sv
rtl/spmv/irz_meta_colidx.sv
rtl/spgemm/irz_gemm_scan_pkg.sv
rtl/spgemm/irz_gemm_scan_idx.sv
rtl/spgemm/irz_gemm_scan_req.sv
rtl/spgemm/irz_gemm_scan_tag.sv
rtl/spgemm/irz_gemm_scan_bfetch_rowptr.sv
rtl/spgemm/irz_gemm_scan_bfetch_colidx.sv
rtl/spgemm/irz_gemm_scan_bfetch_fill.sv
rtl/spgemm/irz_gemm_scan_bfetch.sv
rtl/spgemm/irz_gemm_scan_walk.sv
rtl/spgemm/irz_gemm_scan_win.sv
rtl/spgemm/irz_gemm_scan.sv
-f rtl/spgemm/irz_gemm_merge.f
rtl/spmv/irz_meta_fetch.sv
