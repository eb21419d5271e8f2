rtl/spgemm/irz_out_pack.sv
rtl/spgemm/irz_out_asm.sv
