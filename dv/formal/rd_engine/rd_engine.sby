[options]
mode bmc
depth 13

[engines]
abc bmc3

[script]
read_slang -D FORMAL irz_pkg.sv irz_fifo.sv irz_fifo_ram.sv irz_ram_1r1w.sv irz_rr_arb.sv irz_skid_flush.sv irz_skid.sv irz_rd_engine_client.sv irz_rd_engine_port.sv irz_rd_engine_core.sv irz_rd_engine_formal.sv --top irz_rd_engine_formal
prep -top irz_rd_engine_formal

[files]
rtl/common/irz_pkg.sv
rtl/common/irz_fifo.sv
rtl/common/irz_fifo_ram.sv
rtl/common/irz_ram_1r1w.sv
rtl/common/irz_rr_arb.sv
rtl/common/irz_skid_flush.sv
rtl/common/irz_skid.sv
rtl/mem/irz_rd_engine_client.sv
rtl/mem/irz_rd_engine_port.sv
rtl/mem/irz_rd_engine_core.sv
dv/formal/rd_engine/irz_rd_engine_formal.sv
