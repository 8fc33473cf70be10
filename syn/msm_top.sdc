# 450 MHz on ASAP7; the library time unit is the picosecond
current_design msm_top

set clk_period 2222
set io_max [expr {$clk_period * 0.3}]
set io_min 20

# Insertion delay of the block's clock tree at WC, as the layout builds it.
# The block's neighbours sit on the same tree, so the ports are timed against
# a virtual copy of the clock with this source latency, and the block's own
# clock carries it as ideal latency until the tree exists. At BC the tree is
# shorter, which makes the output hold check pessimistic by the difference.
set tree_latency 1100

create_clock -name clk -period $clk_period [get_ports i_clk]
set_clock_latency $tree_latency [get_clocks clk]

create_clock -name clk_io -period $clk_period
set_clock_latency -source $tree_latency [get_clocks clk_io]

set_input_delay -max $io_max -clock clk_io [all_inputs -no_clocks]
set_input_delay -min $io_min -clock clk_io [all_inputs -no_clocks]
set_output_delay -max $io_max -clock clk_io [all_outputs]
set_output_delay -min $io_min -clock clk_io [all_outputs]
