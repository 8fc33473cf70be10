# After the clock tree: the port delays refer to the register at the mean of
# the registers' insertion delay, then setup and hold are repaired against it.
# The flow's own repair at this stage is skipped (see config.mk), because it
# would run before the ports are timed against the tree.
#
# The tree itself is the flow's default. In the optimizer and the on-chip tier
# it clocks some macros up to about 300 ps before the registers at WC. A
# smaller sink cluster size or diameter did not change that on the optimizer,
# and every path from or to a macro meets setup and hold after routing (the
# unit's 6_final_port_clock.rpt), so the imbalance is left as it is.
source [file join [file dirname [info script]] corners.tcl]

set_propagated_clock [get_clocks clk]
estimate_parasitics -placement
lassign [clock_sink_arrivals] registers macros
set reference [mean_register $registers]
puts "port delays refer to [get_full_name $reference], [refer_port_delays clk $reference] of them"
write_port_clock_report 4_cts

repair_timing_helper
detailed_placement
check_placement -verbose
