[options]
mode prove
depth 6

[engines]
smtbmc bitwuzla

[script]
read_slang -D FORMAL irz_pkg.sv irz_accum_unit.sv irz_accum_unit_formal.sv --top irz_accum_unit_formal -G Fp64=1
prep -top irz_accum_unit_formal

[files]
rtl/common/irz_pkg.sv
rtl/spgemm/irz_accum_unit.sv
dv/formal/accum/irz_accum_unit_formal.sv
