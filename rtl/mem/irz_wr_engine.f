rtl/mem/irz_wr_engine_pkg.sv
rtl/mem/irz_wr_engine_ingress.sv
rtl/mem/irz_wr_engine_port.sv
rtl/mem/irz_wr_engine_core.sv
rtl/mem/irz_wr_engine.sv
