# After the clock tree: the port delays refer to the register at the mean of
# the registers' insertion delay, as in the unit layouts, then hold is
# repaired at both corners. The flow's own setup repair at this stage is
# skipped (see block.mk).
source [file join [file dirname [info script]] corners.tcl]

set_propagated_clock [all_clocks]
estimate_parasitics -placement
lassign [clock_sink_arrivals] registers macros
set reference [mean_register $registers]
puts "port delays refer to [get_full_name $reference], [refer_port_delays clk $reference] of them"
write_port_clock_report 4_cts

repair_timing -hold -hold_margin $::env(HOLD_SLACK_MARGIN) -verbose
detailed_placement
check_placement -verbose
