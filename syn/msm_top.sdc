# 450 MHz on ASAP7; the library time unit is the picosecond
current_design msm_top

set clk_period 2222

# The block's neighbours get the other 70% of the period on each path
# through a port.
set io_max [expr {$clk_period * 0.3}]

# An input changes no sooner than io_hold after the clock at the block's
# registers, and every output holds its value for io_hold after that clock,
# so two blocks built to this file meet hold between them. The unit layouts
# close hold at every unit port with the same figure (syn/msm_unit.sdc), and
# the block's ports are unit ports there, so the two files must agree.
set io_hold 30

create_clock -name clk -period $clk_period [get_ports i_clk]

# Ports are timed against the clock at the block's registers: the ideal
# clock until the tree exists, then, in the layout, the clock pin of the
# register nearest the registers' mean insertion delay at each corner.
set_input_delay -max $io_max -clock clk [all_inputs -no_clocks]
set_input_delay -min $io_hold -clock clk -add_delay [all_inputs -no_clocks]
set_output_delay -max $io_max -clock clk [all_outputs]
set_output_delay -min [expr {-$io_hold}] -clock clk -add_delay [all_outputs]
