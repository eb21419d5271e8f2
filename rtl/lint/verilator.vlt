`verilator_config

// the package holds constants and field accessors for every unit, and each build uses only some
lint_off -rule UNUSEDPARAM -file "*rtl/common/irz_pkg.sv"
lint_off -rule UNUSEDSIGNAL -file "*rtl/common/irz_pkg.sv"

// the command struct has a field named queue, which is also a C++ word but harmless in RTL
lint_off -rule SYMRSVDWORD -file "*rtl/common/irz_pkg.sv"

// assertions sample the asynchronous reset in their disable iff clause
lint_off -rule SYNCASYNCNET

// the top leaves the ports of units that are not in this build open, and their client slots unused
lint_off -rule PINCONNECTEMPTY -file "*rtl/top/irz_spgemm_top.sv"
lint_off -rule UNUSEDSIGNAL -file "*rtl/top/irz_spgemm_top.sv" -match "*rd_req_ready*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/top/irz_spgemm_top.sv" -match "*rd_rsp_valid*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/top/irz_spgemm_top.sv" -match "*wr_ready*"
