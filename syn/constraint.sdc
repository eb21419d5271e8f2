set clk_name core_clock
set clk_port_name clk_i
set clk_period 2780

# port budgets in ps
set input_delay_max 560
set input_delay_min 20
set output_delay_max 560
set output_delay_min 20

set clk_port [get_ports $clk_port_name]
create_clock -name $clk_name -period $clk_period $clk_port

# a neighbouring piece drives or takes each port from a flop on the same balanced clock tree, so
# every port delay counts from the clock arrival at a flop of this piece; before clock tree
# synthesis that arrival is the ideal edge
set clock_pins [all_registers -clock_pins]
set reference {}
if {[llength $clock_pins] > 0} {
  set reference [list -reference_pin [lindex $clock_pins 0]]
}

# rst_ni is timed like any other input, because the flow buffers its net after placement
set data_inputs [delete_from_list [all_inputs] $clk_port]
set_input_delay -max $input_delay_max -clock $clk_name {*}$reference $data_inputs
set_input_delay -min $input_delay_min -clock $clk_name {*}$reference $data_inputs
set_output_delay -max $output_delay_max -clock $clk_name {*}$reference [all_outputs]
set_output_delay -min $output_delay_min -clock $clk_name {*}$reference [all_outputs]
