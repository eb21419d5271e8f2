[options]
mode prove
depth 6

[engines]
smtbmc bitwuzla

[script]
read_slang -D FORMAL irz_pkg.sv irz_rst_stage.sv irz_cmd_reg.sv irz_fifo.sv irz_out_pack.sv irz_out_value_queue.sv irz_out_asm.sv irz_out_asm_sva.sv irz_out_asm_bind.sv irz_out_asm_formal.sv --top irz_out_asm_formal
prep -top irz_out_asm_formal

[files]
rtl/common/irz_pkg.sv
rtl/common/irz_rst_stage.sv
rtl/common/irz_cmd_reg.sv
rtl/common/irz_fifo.sv
rtl/spgemm/irz_out_pack.sv
rtl/spgemm/irz_out_value_queue.sv
rtl/spgemm/irz_out_asm.sv
dv/formal/out_asm/irz_out_asm_sva.sv
dv/formal/out_asm/irz_out_asm_bind.sv
dv/formal/out_asm/irz_out_asm_formal.sv
