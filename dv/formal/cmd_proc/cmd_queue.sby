[options]
mode prove
depth 2

[engines]
smtbmc yices

[script]
read_slang -D FORMAL irz_pkg.sv irz_fifo.sv irz_wrr_arb.sv irz_cmd_pkg.sv irz_cmd_queue.sv irz_cmd_seq.sv irz_cmd_record.sv irz_cmd_ring_sva.sv irz_cmd_proc_formal.sv --top irz_cmd_proc_formal
prep -top irz_cmd_proc_formal

[files]
rtl/common/irz_pkg.sv
rtl/common/irz_fifo.sv
rtl/common/irz_wrr_arb.sv
rtl/cmd/irz_cmd_pkg.sv
rtl/cmd/irz_cmd_queue.sv
rtl/cmd/irz_cmd_seq.sv
rtl/cmd/irz_cmd_record.sv
dv/formal/cmd_proc/irz_cmd_ring_sva.sv
dv/formal/cmd_proc/irz_cmd_proc_formal.sv
