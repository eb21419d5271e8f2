-f rtl/irz_spgemm.f
dv/tb/irz_tb.vlt
dv/tb/irz_tb_pkg.sv
dv/tb/irz_tb_axi_rd.sv
dv/tb/irz_tb_axi_wr.sv
dv/tb/irz_tb_host.sv
dv/tb/irz_tb_csr_check.sv
dv/tb/irz_tb_region_check.sv
dv/tb/irz_tb_cover.sv
dv/tb/irz_tb_spmv_stall.sv
dv/tb/irz_tb_rd_port_use.sv
dv/tb/irz_tb.sv
