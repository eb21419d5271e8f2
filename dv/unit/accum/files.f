-f rtl/spgemm/irz_accum.f
dv/unit/accum/accum_env.sv
dv/unit/accum/accum_tb.sv
