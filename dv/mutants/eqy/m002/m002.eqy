[gold]
read_slang -D SYNTHESIS --ignore-assertions --top irz_rd_engine_client gold/rtl/common/irz_pkg.sv gold/rtl/common/irz_fifo.sv gold/rtl/common/irz_ram_1r1w.sv gold/rtl/common/irz_fifo_ram.sv gold/rtl/mem/irz_rd_engine_client.sv
prep -top irz_rd_engine_client
flatten
memory -nomap

[gate]
read_slang -D SYNTHESIS --ignore-assertions --top irz_rd_engine_client gate/rtl/common/irz_pkg.sv gate/rtl/common/irz_fifo.sv gate/rtl/common/irz_ram_1r1w.sv gate/rtl/common/irz_fifo_ram.sv gate/rtl/mem/irz_rd_engine_client.sv
prep -top irz_rd_engine_client
flatten
memory -nomap

# the mutated flop and the valid bit that qualifies it are proved together from reset
[match irz_rd_engine_client]
gold-nomatch cur_done_q
gate-nomatch cur_done_q
gold-nomatch cur_valid_q
gate-nomatch cur_valid_q

[collect *]
join *

# the bank read mux has no state, so it is proved without the undefined-value model, which costs
# minutes on 8,192 input bits
[strategy wide]
use sby
pin irz_rd_engine_client.u_out.in_data_i
noapply *
xprop off
engine smtbmc bitwuzla
depth 2

[strategy induction]
use sby
engine smtbmc bitwuzla
depth 3

# the partitions holding cur_valid_q and cur_done_q are not 3-inductive
[strategy pdr]
use sby
engine abc pdr
