[options]
mode prove

[engines]
abc pdr

[script]
read_slang -D FORMAL irz_fifo.sv irz_fifo_formal.sv irz_fifo_formal_top.sv --top irz_fifo_formal_top
prep -top irz_fifo_formal_top

[files]
rtl/common/irz_fifo.sv
dv/formal/fifo/irz_fifo_formal.sv
dv/formal/fifo/irz_fifo_formal_top.sv
