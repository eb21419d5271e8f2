select -assert-none t:$dlatch t:$adlatch t:$dlatchsr t:$sr

# check takes time in the square of a cell's width, and the flop arrays give multiplexer and bitwise
# cells of up to 32,768 bits. Such cells of 256 bits or more are split into single-bit cells first,
# which keeps every driver, load and path.
simplemap t:$mux t:$bwmux t:$demux %u %u r:WIDTH>=256 %i
simplemap t:$and t:$or t:$xor t:$xnor t:$not %u %u %u %u r:Y_WIDTH>=256 %i

# each module on its own
check -assert

# loops across modules
# Flops and memory writes carry no combinational path, so they are removed before the design is
# flattened. async2sync first turns every asynchronous reset or load into a multiplexer, so those
# paths stay. opt_clean runs only before flatten, because on the flat netlist it would also drop
# loops that no longer reach a top output.
async2sync
delete t:$*ff* t:$_*FF* t:$memwr* t:$meminit*
opt_clean
flatten
setundef -undriven -zero
check -assert
