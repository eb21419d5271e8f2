foreach lib $::env(LIB_FILES) {
  read_liberty $lib
}
read_verilog $::env(NETLIST)
link_design $::env(DESIGN_NAME)

# the model holds the lane's own delays, so only the clock is set
create_clock -name clk -period 2780 [get_ports clk_i]
write_timing_model -library_name $::env(DESIGN_NAME) -cell_name $::env(DESIGN_NAME) $::env(MODEL)
