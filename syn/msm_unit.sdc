# 450 MHz on ASAP7 for a unit on its own; the library time unit is the picosecond

set clk_period 2222
set io_max [expr {$clk_period * 0.3}]
set io_min 20

# Insertion delay at WC of a unit's own clock tree, far shorter than the
# block's (the offsets fetch builds about 280 ps). The ports are timed against
# a virtual clock with this source latency, and the unit's clock carries it as
# ideal latency until the tree exists, as in the block's constraints. The tree
# at BC is about half as long, so at BC the output hold check is pessimistic
# and the input hold check optimistic by the difference.
set tree_latency 280

create_clock -name clk -period $clk_period [get_ports i_clk]
set_clock_latency $tree_latency [get_clocks clk]

create_clock -name clk_io -period $clk_period
set_clock_latency -source $tree_latency [get_clocks clk_io]

set_input_delay -max $io_max -clock clk_io [all_inputs -no_clocks]
set_input_delay -min $io_min -clock clk_io [all_inputs -no_clocks]
set_output_delay -max $io_max -clock clk_io [all_outputs]
set_output_delay -min $io_min -clock clk_io [all_outputs]
