rtl/arith/irz_arith_delay.sv
rtl/arith/irz_fma_core.sv
rtl/arith/irz_fma_fp32.sv
rtl/arith/irz_fma_fp64.sv
rtl/spmv/irz_spmv_dispatch.sv
rtl/spmv/irz_spmv_idx_buf.sv
rtl/spmv/irz_spmv_stage.sv
rtl/spmv/irz_spmv_unit_ctx.sv
rtl/spmv/irz_spmv_unit_idx_req.sv
rtl/spmv/irz_spmv_unit_issue.sv
rtl/spmv/irz_spmv_unit_sum.sv
rtl/spmv/irz_spmv_unit.sv
rtl/spmv/irz_spmv_gather_set.sv
rtl/spmv/irz_spmv_gather_group.sv
rtl/spmv/irz_spmv_gather.sv
-f rtl/spmv/irz_scale.f
rtl/spmv/irz_spmv_path.sv
