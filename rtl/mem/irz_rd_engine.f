rtl/mem/irz_rd_engine_port.sv
rtl/mem/irz_rd_engine_client.sv
rtl/mem/irz_rd_engine_core.sv
rtl/mem/irz_rd_engine.sv
