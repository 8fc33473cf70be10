# 450 MHz on ASAP7 for a unit on its own; the library time unit is the picosecond

set clk_period 2222
set io_max [expr {$clk_period * 0.3}]
set io_min 20

create_clock -name clk -period $clk_period [get_ports i_clk]

set_input_delay -max $io_max -clock clk [all_inputs -no_clocks]
set_input_delay -min $io_min -clock clk [all_inputs -no_clocks]
set_output_delay -max $io_max -clock clk [all_outputs]
set_output_delay -min $io_min -clock clk [all_outputs]
