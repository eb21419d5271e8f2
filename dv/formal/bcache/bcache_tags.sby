[options]
mode prove
depth 6

[engines]
smtbmc bitwuzla

[script]
read_slang -D FORMAL irz_pkg.sv irz_ram_1r1w.sv irz_bcache_pkg.sv irz_bcache_tags.sv irz_bcache_tags_formal.sv --top irz_bcache_tags_formal
prep -top irz_bcache_tags_formal

[files]
rtl/common/irz_pkg.sv
rtl/common/irz_ram_1r1w.sv
rtl/spgemm/irz_bcache_pkg.sv
rtl/spgemm/irz_bcache_tags.sv
dv/formal/bcache/irz_bcache_tags_formal.sv
