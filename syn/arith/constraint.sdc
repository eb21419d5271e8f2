set clk_period 2780

create_clock -name clk -period $clk_period [get_ports clk_i]

# every lane input is driven from a flop in the block unit, so a short launch delay is used
set_input_delay -max 150 -clock clk [delete_from_list [all_inputs] [get_ports {clk_i rst_ni}]]
set_input_delay -min 0 -clock clk [delete_from_list [all_inputs] [get_ports {clk_i rst_ni}]]
set_output_delay -max 150 -clock clk [all_outputs]
set_output_delay -min 0 -clock clk [all_outputs]

# the reset is not buffered before placement, so only data pins are timed here
set_false_path -from [get_ports rst_ni]
