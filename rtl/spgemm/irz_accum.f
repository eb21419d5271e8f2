rtl/spgemm/irz_accum_unit.sv
rtl/spgemm/irz_accum_drain.sv
rtl/spgemm/irz_accum_check.sv
rtl/spgemm/irz_accum.sv
