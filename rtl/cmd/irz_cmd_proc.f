rtl/cmd/irz_cmd_pkg.sv
rtl/cmd/irz_cmd_queue.sv
rtl/cmd/irz_cmd_apb.sv
rtl/cmd/irz_cmd_check.sv
rtl/cmd/irz_cmd_seq.sv
rtl/cmd/irz_cmd_record.sv
rtl/cmd/irz_cmd_proc.sv
