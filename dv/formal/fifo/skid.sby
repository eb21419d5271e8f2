[options]
mode prove

[engines]
abc pdr

[script]
read_slang -D FORMAL irz_skid_flush.sv irz_skid.sv irz_skid_formal.sv --top irz_skid_formal
prep -top irz_skid_formal

[files]
rtl/common/irz_skid_flush.sv
rtl/common/irz_skid.sv
dv/formal/fifo/irz_skid_formal.sv
