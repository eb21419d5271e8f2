rtl/spmm/irz_spmm_src_breq.sv
rtl/spmm/irz_spmm_src.sv
rtl/spmm/irz_spmm_gather_pkg.sv
rtl/spmm/irz_spmm_gather_addr.sv
rtl/spmm/irz_spmm_gather_issue.sv
rtl/spmm/irz_spmm_gather_pack_row.sv
rtl/spmm/irz_spmm_gather_pack_emit.sv
rtl/spmm/irz_spmm_gather_pack.sv
rtl/spmm/irz_spmm_gather.sv
