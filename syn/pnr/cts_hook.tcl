# After the clock tree: the port clock takes the tree's insertion delay, then
# setup and hold are repaired against it. The flow's own repair at this stage
# is skipped (see config.mk), because it would run before the ports are timed
# against the tree.
source [file join [file dirname [info script]] corners.tcl]

set_propagated_clock [get_clocks clk]
estimate_parasitics -placement
if {[llength [get_clocks -quiet clk_io]]} {
  lassign [tree_insertion BC clk] bc_early bc_late
  lassign [tree_insertion WC clk] wc_early wc_late
  set_clock_latency -source -min $bc_early [get_clocks clk_io]
  set_clock_latency -source -max $wc_late [get_clocks clk_io]
  puts [format "port clock latency: %.1f ps for hold (BC %.1f to %.1f), %.1f ps for setup (WC %.1f to %.1f)" \
    $bc_early $bc_early $bc_late $wc_late $wc_early $wc_late]
}

repair_timing_helper
detailed_placement
check_placement -verbose
