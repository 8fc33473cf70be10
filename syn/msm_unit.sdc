# 450 MHz on ASAP7 for one unit laid out alone; the library time unit is the picosecond

set clk_period 2222

# A path from one unit to the next is split at the unit border. The output
# delay of the sending unit and the input delay of the receiving unit add up
# to one period, so the two units' budgets together never exceed the period.
# The wires between units are not in either budget.
set io_max [expr {$clk_period * 0.5}]

# Hold is split the same way: the sending unit keeps its outputs for at least
# io_hold after the clock at its registers, and the receiving unit needs no
# more than that beyond its own registers' hold time.
set io_hold 30

create_clock -name clk -period $clk_period [get_ports i_clk]

# The block's tree clocks the registers of every unit at the same time, at
# each corner, so a port is timed against the clock at this unit's own
# registers. Until the unit's tree exists that is the ideal clock. Once it is
# built the layout refers every port delay to the clock pin of the register
# nearest the mean insertion delay of the unit's registers, macros left out,
# so that each corner and each later step, the routed one included, times
# the ports against the clock that those registers see there. A latency on a
# virtual clock would hold one value for both corners, and the tree is about
# twice as long at WC as at BC.

# The reset comes from the block's own input port with no unit before it, so
# it takes the block's input budget. Its gates close the block's ports in
# the first cycle of reset, and those gates get the rest of the output budget.
set reset_max [expr {$clk_period * 0.3}]

set_input_delay -max $io_max -clock clk [all_inputs -no_clocks]
set_input_delay -max $reset_max -clock clk [get_ports i_rst_n]
set_input_delay -min $io_hold -clock clk -add_delay [all_inputs -no_clocks]
set_output_delay -max $io_max -clock clk [all_outputs]
set_output_delay -min [expr {-$io_hold}] -clock clk -add_delay [all_outputs]
