`verilator_config

// testbench models update their reference state with blocking assignments inside clocked blocks
lint_off -rule BLKSEQ -file "*dv/*"

// stimulus draws 32-bit $urandom values into narrow fields and sums into int counters
lint_off -rule WIDTHEXPAND -file "*dv/*"
lint_off -rule WIDTHTRUNC -file "*dv/*"

// monitors and memory models take whole structs and look at only some fields
lint_off -rule UNUSEDSIGNAL -file "*dv/*"
lint_off -rule UNUSEDPARAM -file "*dv/*"

// testbench variables may carry a declaration value and later procedural updates
lint_off -rule PROCASSINIT -file "*dv/*"

// reference arithmetic in shortreal is promoted to real by Verilator, which is exact
lint_off -rule SHORTREAL -file "*dv/*"

// testbench models and checkers sample the reset in clocked code
lint_off -rule SYNCASYNCNET -file "*dv/*"
