rtl/arith/irz_arith_delay.sv
rtl/arith/irz_fma_core.sv
rtl/arith/irz_fma_fp32.sv
rtl/arith/irz_fma_fp64.sv
rtl/arith/irz_mac_int8.sv
rtl/arith/irz_block_stage_delay.sv
rtl/arith/irz_block_unit.sv
rtl/arith/irz_block_issue.sv
rtl/arith/irz_block_group_slice.sv
rtl/arith/irz_block_array.sv
