# 450 MHz on ASAP7 for one unit laid out alone; the library time unit is the picosecond

set clk_period 2222

# A path from one unit to the next is split at the unit border. The output
# delay of the sending unit and the input delay of the receiving unit add up
# to one period, so the two units' budgets together never exceed the period.
# The wires between units are not in either budget.
set io_max [expr {$clk_period * 0.5}]

# Hold is split the same way: the sending unit keeps its outputs for at least
# io_hold after the clock at its clock port, and the receiving unit adds
# whatever its own tree's insertion delay needs beyond that.
set io_hold 40

# The ports are timed against the clock at the unit's clock port, which the
# block's tree drives at the same time for every unit. Once the unit's own
# tree is built its insertion delay counts against its outputs and for its
# inputs, as it will in the block.
create_clock -name clk -period $clk_period [get_ports i_clk]

# The reset comes from the block's own input port with no unit before it, so
# it takes the block's input budget. Its gates close the block's ports in
# the first cycle of reset, and those gates get the rest of the output budget.
set reset_max [expr {$clk_period * 0.3}]

set_input_delay -max $io_max -clock clk [all_inputs -no_clocks]
set_input_delay -max $reset_max -clock clk [get_ports i_rst_n]
set_input_delay -min $io_hold -clock clk [all_inputs -no_clocks]
set_output_delay -max $io_max -clock clk [all_outputs]
set_output_delay -min [expr {-$io_hold}] -clock clk [all_outputs]
