`verilator_config

// the package holds constants and field accessors for every unit, and each build uses only some
lint_off -rule UNUSEDPARAM -file "*rtl/common/irz_pkg.sv"
lint_off -rule UNUSEDSIGNAL -file "*rtl/common/irz_pkg.sv"

// the command struct has a field named queue, which is also a C++ word but harmless in RTL
lint_off -rule SYMRSVDWORD -file "*rtl/common/irz_pkg.sv"

// the reset stage and the reset synchronizer shift the release through their own flops, and the
// last one resets the logic behind them asynchronously; verilator reports a net once, so a data use
// of a unit's own reset is hidden here too
lint_off -rule SYNCASYNCNET -file "*rtl/common/irz_rst_stage.sv" -match "*rst_stage.stage_q'*"
lint_off -rule SYNCASYNCNET -file "*rtl/common/irz_rst_sync.sv" -match "*rst_sync.sync_q'*"

// the reset input of a build is sampled only by assertions, in their disable iff clause or, in the
// reset stage and synchronizer, to check that the output is low in reset; each waiver matches the
// sync usage that the message shows, so any other use of the input still fails
lint_off -rule SYNCASYNCNET -file "*rtl/*.sv" -match "*: 'rst_ni'*Location of sync usage*disable iff (!rst_ni*"
lint_off -rule SYNCASYNCNET -file "*rtl/*.sv" -match "*: 'rst_ni'*Location of sync usage*@(posedge clk_i) !rst_ni |-> !rst_no;*"

// the command processor counts records by their done pulses, so the top leaves the write engine's
// record idle open; the write engine's unit testbench checks it
lint_off -rule PINCONNECTEMPTY -file "*rtl/top/irz_spgemm_top.sv" -match "*: 'rec_idle_o'*"
