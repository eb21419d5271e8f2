+define+IRZ_MACROS
dv/unit/common_macros/fakeram7_256x256.sv
dv/unit/common_macros/fakeram7_64x256.sv
dv/unit/common_macros/fakeram7_128x64.sv
dv/unit/common_macros/fakeram7_256x32.sv
dv/unit/common_macros/fakeregfile_128x64.sv
dv/unit/common_macros/fakeregfile_64x64.sv
dv/unit/common_macros/fakeregfile_32x46.sv
dv/unit/common/common_ram_check.sv
dv/unit/common_macros/common_macros_tb.sv
