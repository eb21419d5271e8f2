-f rtl/spmv/irz_meta_fetch.f
-f rtl/spmv/irz_spmv_path.f
dv/unit/spmv/spmv_tb_pkg.sv
-f rtl/mem/irz_rd_engine.f
dv/unit/spmv/spmv_tb_axi_rd.sv
dv/unit/spmv/spmv_tb_array.sv
dv/unit/spmv/spmv_tb_wr.sv
dv/unit/spmv/spmv_tb_harness.sv
dv/unit/spmv/spmv_tb.sv
dv/tb/irz_tb_spmv_stall.sv
dv/tb/irz_tb_rd_port_use.sv
