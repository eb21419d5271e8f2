rtl/spmv/irz_meta_rowptr.sv
rtl/convert/irz_convert_csr_pack.sv
rtl/convert/irz_convert_csr_req.sv
rtl/convert/irz_convert_csr_pass.sv
rtl/convert/irz_convert_csr_emit.sv
rtl/convert/irz_convert_csr_core.sv
rtl/convert/irz_convert_csr.sv
dv/unit/convert_csr/convert_csr_tb_pkg.sv
dv/unit/convert_csr/convert_csr_tb_rd.sv
dv/unit/convert_csr/convert_csr_tb.sv
