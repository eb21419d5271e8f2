`verilator_config

// the memory models and the host keep their state in blocking variables and drive ports with
// nonblocking assignments
lint_off -rule BLKSEQ -file "*dv/tb/*"

// the random generator class sits in the testbench package
lint_off -rule DECLFILENAME -file "*dv/tb/irz_tb_pkg.sv"
