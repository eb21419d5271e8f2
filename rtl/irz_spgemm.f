-f rtl/cmd/irz_cmd_proc.f
-f rtl/mem/irz_rd_engine.f
-f rtl/mem/irz_wr_engine.f
-f rtl/arith/irz_block_array.f
-f rtl/spmv/irz_meta_fetch.f
-f rtl/spgemm/irz_bcache.f
-f rtl/spgemm/irz_gemm_feed.f
-f rtl/spgemm/irz_accum.f
-f rtl/spgemm/irz_out_asm.f
-f rtl/spmm/irz_spmm.f
-f rtl/convert/irz_convert.f
-f rtl/vec/irz_vec_unit.f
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
rtl/top/irz_spgemm_top.sv
