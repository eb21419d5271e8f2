rtl/common/irz_pkg.sv
rtl/common/irz_ram_sp.sv
rtl/common/irz_fifo.sv
rtl/arith/irz_block_issue.sv
-f rtl/spgemm/irz_gemm_feed.f
dv/unit/gemm_feed/gemm_feed_tb_pkg.sv
dv/unit/gemm_feed/gemm_feed_env.sv
dv/unit/gemm_feed/gemm_feed_tb.sv
