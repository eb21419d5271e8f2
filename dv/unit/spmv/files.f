-f rtl/spmv/irz_meta_fetch.f
-f rtl/spmv/irz_spmv_path.f
dv/unit/spmv/spmv_tb_pkg.sv
dv/unit/spmv/spmv_tb_rd.sv
dv/unit/spmv/spmv_tb_array.sv
dv/unit/spmv/spmv_tb_wr.sv
dv/unit/spmv/spmv_tb_harness.sv
dv/unit/spmv/spmv_tb.sv
