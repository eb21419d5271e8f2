dv/unit/common/common_ram_check.sv
dv/unit/common/common_fifo_check.sv
dv/unit/common/common_tb.sv
