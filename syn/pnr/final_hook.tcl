# After the final extraction: the port delays refer to the register nearest
# the registers' mean on the routed clock, in place of the one picked on the
# estimate after the clock tree, then figures from the routed layout.
source [file join [file dirname [info script]] corners.tcl]

set tree_reference [lindex [port_reference] 0]
lassign [clock_sink_arrivals] registers macros
refer_port_delays clk [mean_register $registers]

write_layout_summary 6_final
write_port_clock_report 6_final $tree_reference
write_block_port_report 6_final
