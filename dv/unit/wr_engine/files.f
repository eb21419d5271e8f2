-f rtl/mem/irz_wr_engine.f
dv/unit/wr_engine/wr_engine_tb_pkg.sv
dv/unit/wr_engine/wr_engine_env.sv
dv/unit/wr_engine/wr_engine_tb.sv
dv/formal/wr_engine/irz_wr_engine_port_sva.sv
