[options]
mode prove

[engines]
abc pdr

[script]
read_slang -D FORMAL irz_fifo.sv irz_ram_1r1w.sv irz_fifo_ram.sv irz_fifo_formal.sv irz_fifo_formal_top.sv --top irz_fifo_formal_top -G Ram=1 -G MinDepth=4 -G MaxDepth=5
prep -top irz_fifo_formal_top

[files]
rtl/common/irz_fifo.sv
rtl/common/irz_ram_1r1w.sv
rtl/common/irz_fifo_ram.sv
dv/formal/fifo/irz_fifo_formal.sv
dv/formal/fifo/irz_fifo_formal_top.sv
