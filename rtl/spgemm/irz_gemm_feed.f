rtl/spgemm/irz_gemm_feed_pkg.sv
rtl/spgemm/irz_gemm_feed_abuf.sv
rtl/spgemm/irz_gemm_feed_load.sv
rtl/spgemm/irz_gemm_feed_member.sv
rtl/spgemm/irz_gemm_feed_intake.sv
rtl/spgemm/irz_gemm_feed_job_queue.sv
rtl/spgemm/irz_gemm_feed_dispatch.sv
rtl/spgemm/irz_gemm_feed.sv
