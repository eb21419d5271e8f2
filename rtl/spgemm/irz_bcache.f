rtl/spgemm/irz_bcache_pkg.sv
rtl/spgemm/irz_bcache_tags.sv
rtl/spgemm/irz_bcache_fill.sv
rtl/spgemm/irz_bcache_data_slice.sv
rtl/spgemm/irz_bcache_data.sv
rtl/spgemm/irz_bcache_deliver.sv
rtl/spgemm/irz_bcache.sv
