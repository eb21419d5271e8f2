-f rtl/spgemm/irz_out_asm.f
dv/unit/out_asm/out_asm_tb.sv
