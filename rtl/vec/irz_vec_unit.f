rtl/arith/irz_fma_core.sv
rtl/arith/irz_fma_fp32.sv
rtl/arith/irz_fma_fp64.sv
rtl/vec/irz_vec_fetch.sv
rtl/vec/irz_vec_dot.sv
rtl/vec/irz_vec_int8_lane.sv
rtl/vec/irz_vec_lanes.sv
rtl/vec/irz_vec_unit.sv
