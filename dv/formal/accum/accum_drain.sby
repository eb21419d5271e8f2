[options]
mode prove
depth 4

[engines]
smtbmc bitwuzla

[script]
read_slang -D FORMAL irz_pkg.sv irz_rst_stage.sv irz_cmd_reg.sv irz_fifo.sv irz_ram_1r1w.sv irz_accum_unit.sv irz_accum_drain.sv irz_accum.sv irz_accum_drain_formal.sv --top irz_accum_drain_formal
prep -top irz_accum_drain_formal

[files]
rtl/common/irz_pkg.sv
rtl/common/irz_rst_stage.sv
rtl/common/irz_cmd_reg.sv
rtl/common/irz_fifo.sv
rtl/common/irz_ram_1r1w.sv
rtl/spgemm/irz_accum_unit.sv
rtl/spgemm/irz_accum_drain.sv
rtl/spgemm/irz_accum.sv
dv/formal/accum/irz_accum_drain_formal.sv
