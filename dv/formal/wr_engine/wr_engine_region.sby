[options]
mode bmc
depth 10

[engines]
abc bmc3

[script]
read_slang -D FORMAL irz_pkg.sv irz_fifo.sv irz_fifo_ram.sv irz_ram_1r1w_formal.sv irz_rr_arb.sv irz_wr_engine_pkg.sv irz_wr_engine_ingress.sv irz_wr_engine_port.sv irz_wr_engine_core.sv irz_wr_engine_formal.sv --top irz_wr_engine_formal
prep -top irz_wr_engine_formal

[files]
rtl/common/irz_pkg.sv
rtl/common/irz_fifo.sv
rtl/common/irz_fifo_ram.sv
dv/formal/wr_engine/irz_ram_1r1w_formal.sv
rtl/common/irz_rr_arb.sv
rtl/mem/irz_wr_engine_pkg.sv
rtl/mem/irz_wr_engine_ingress.sv
rtl/mem/irz_wr_engine_port.sv
rtl/mem/irz_wr_engine_core.sv
dv/formal/wr_engine/irz_wr_engine_formal.sv
