-f rtl/spgemm/irz_out_asm.f
dv/unit/out_asm/out_asm_tb.sv
dv/formal/out_asm/irz_out_asm_sva.sv
dv/formal/out_asm/irz_out_asm_bind.sv
dv/formal/out_asm/irz_out_pack_sva.sv
dv/formal/out_asm/irz_out_pack_bind.sv
