rtl/common/irz_pkg.sv
rtl/common/irz_rst_sync.sv
rtl/common/irz_rst_stage.sv
rtl/common/irz_cmd_reg.sv
rtl/common/irz_ram_sp.sv
rtl/common/irz_ram_1r1w.sv
rtl/common/irz_fifo.sv
rtl/common/irz_fifo_ram.sv
rtl/common/irz_skid_flush.sv
rtl/common/irz_skid.sv
rtl/common/irz_rr_arb.sv
rtl/common/irz_wrr_arb.sv
