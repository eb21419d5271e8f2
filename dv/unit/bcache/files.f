-f rtl/spgemm/irz_bcache.f
dv/unit/bcache/bcache_tb_pkg.sv
dv/unit/bcache/bcache_env.sv
dv/unit/bcache/bcache_tb.sv
