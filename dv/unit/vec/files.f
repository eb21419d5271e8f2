-f rtl/vec/irz_vec_unit.f
dv/unit/vec/vec_tb.sv
