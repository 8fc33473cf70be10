# After the clock tree: the port clocks take the tree's insertion delay, then
# setup and hold are repaired against it. The flow's own repair at this stage
# is skipped (see config.mk), because it would run before the ports are timed
# against the tree.
source [file join [file dirname [info script]] corners.tcl]

set_propagated_clock [get_clocks clk]
estimate_parasitics -placement
foreach {corner port_clock} {WC clk_io_setup BC clk_io_hold} {
  lassign [tree_insertion $corner clk] early late
  set mean [expr {($early + $late) / 2.0}]
  set_clock_latency -source $mean [get_clocks $port_clock]
  puts [format "%s latency %.1f ps, insertion at %s %.1f to %.1f ps" $port_clock $mean $corner $early $late]
}

repair_timing_helper
detailed_placement
check_placement -verbose
