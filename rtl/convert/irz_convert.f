rtl/spgemm/irz_out_pack.sv
rtl/spmv/irz_meta_rowptr.sv
rtl/convert/irz_convert_bcsr_pkg.sv
rtl/convert/irz_convert_bcsr_walk.sv
rtl/convert/irz_convert_bcsr_rowptr.sv
rtl/convert/irz_convert_bcsr_lane.sv
rtl/convert/irz_convert_bcsr_rdch.sv
rtl/convert/irz_convert_bcsr_merge.sv
rtl/convert/irz_convert_bcsr_vpack.sv
rtl/convert/irz_convert_bcsr_wport.sv
rtl/convert/irz_convert_bcsr_write.sv
rtl/convert/irz_convert_bcsr.sv
rtl/convert/irz_convert_csr_pack.sv
rtl/convert/irz_convert_csr_req.sv
rtl/convert/irz_convert_csr_pass.sv
rtl/convert/irz_convert_csr_emit.sv
rtl/convert/irz_convert_csr_core.sv
rtl/convert/irz_convert_csr.sv
rtl/convert/irz_convert.sv
