dv/gate/irz_gate_array.sv
dv/tb/irz_tb_pkg.sv
dv/tb/irz_tb_axi_rd.sv
dv/tb/irz_tb_axi_wr.sv
dv/tb/irz_tb_host.sv
dv/gate/irz_gate_tb.sv
