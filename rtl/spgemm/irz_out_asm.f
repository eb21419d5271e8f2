rtl/spgemm/irz_out_pack.sv
rtl/spgemm/irz_out_value_queue.sv
rtl/spgemm/irz_out_asm.sv
