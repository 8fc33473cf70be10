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

# The block's tree clocks the registers of every unit at the same time, so
# the ports are timed against virtual copies of the clock at the unit's
# registers, one for setup and one for hold. Until the unit's tree exists
# they have no latency. The layout's clock tree step then gives the setup copy
# the tree's mean insertion delay at WC and the hold copy its mean at BC,
# before it repairs setup and hold. One copy each keeps a path from an input
# to an output launched and captured at the same time.
create_clock -name clk_io_setup -period $clk_period
create_clock -name clk_io_hold -period $clk_period

# The reset comes from the block's own input port with no unit before it, so
# it takes the block's input budget. Its gates close the block's ports in
# the first cycle of reset, and those gates get the rest of the output budget.
set reset_max [expr {$clk_period * 0.3}]

set_input_delay -max $io_max -clock clk_io_setup [all_inputs -no_clocks]
set_input_delay -max $reset_max -clock clk_io_setup [get_ports i_rst_n]
set_input_delay -min $io_hold -clock clk_io_hold -add_delay [all_inputs -no_clocks]
set_output_delay -max $io_max -clock clk_io_setup [all_outputs]
set_output_delay -min [expr {-$io_hold}] -clock clk_io_hold -add_delay [all_outputs]
