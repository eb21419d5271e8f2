set clk_period 2780

create_clock -name clk -period $clk_period [get_ports clk_i]

# rst_ni is left unconstrained because its net is not buffered before placement
set data_inputs [delete_from_list [all_inputs] [get_ports {clk_i rst_ni}]]

# every lane input is driven from a flop in the block unit, so a short launch delay is used
set_input_delay -max 150 -clock clk $data_inputs
set_input_delay -min 0 -clock clk $data_inputs
set_output_delay -max 150 -clock clk [all_outputs]
set_output_delay -min 0 -clock clk [all_outputs]
