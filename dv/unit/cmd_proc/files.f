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
rtl/cmd/irz_cmd_pkg.sv
rtl/cmd/irz_cmd_queue.sv
rtl/cmd/irz_cmd_apb.sv
rtl/cmd/irz_cmd_check.sv
rtl/cmd/irz_cmd_seq.sv
rtl/cmd/irz_cmd_record.sv
rtl/cmd/irz_cmd_proc.sv
+incdir+dv/unit/cmd_proc
dv/unit/cmd_proc/cmd_proc_apb_if.sv
dv/unit/cmd_proc/cmd_proc_tb_pkg.sv
dv/unit/cmd_proc/cmd_proc_tb.sv
dv/formal/cmd_proc/irz_cmd_ring_sva.sv
dv/formal/cmd_proc/irz_cmd_ring_bind.sv
