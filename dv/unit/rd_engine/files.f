rtl/mem/irz_rd_engine_port.sv
rtl/mem/irz_rd_engine_client.sv
rtl/mem/irz_rd_engine_core.sv
rtl/mem/irz_rd_engine.sv
dv/unit/rd_engine/rd_engine_tb_pkg.sv
dv/unit/rd_engine/rd_engine_mem.sv
dv/unit/rd_engine/rd_engine_env.sv
dv/unit/rd_engine/rd_engine_tb.sv
