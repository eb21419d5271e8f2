rtl/spmv/irz_meta_rowptr.sv
rtl/spmv/irz_meta_colidx.sv
rtl/spmv/irz_meta_fetch.sv
