[options]
mode prove
depth 2

[engines]
smtbmc bitwuzla

[script]
read_slang -D FORMAL irz_pkg.sv irz_fifo.sv irz_out_pack.sv irz_out_pack_sva.sv irz_out_pack_bind.sv irz_out_pack_formal.sv --top irz_out_pack_formal -G EntryBytes=4
prep -top irz_out_pack_formal

[files]
rtl/common/irz_pkg.sv
rtl/common/irz_fifo.sv
rtl/spgemm/irz_out_pack.sv
dv/formal/out_asm/irz_out_pack_sva.sv
dv/formal/out_asm/irz_out_pack_bind.sv
dv/formal/out_asm/irz_out_pack_formal.sv
