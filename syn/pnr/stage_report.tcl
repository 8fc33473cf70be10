# figures and netlist of a stage before global route, for a run cut short there
source $::env(SCRIPTS_DIR)/load.tcl
load_design $::env(PNR_REPORT_STAGE).odb $::env(PNR_REPORT_STAGE).sdc

# the clock tree is timed as built once it exists
if {[string match "4_*" $::env(PNR_REPORT_STAGE)]} {
  set_propagated_clock [all_clocks]
}
estimate_parasitics -placement

source [file join [file dirname [info script]] corners.tcl]
write_layout_summary $::env(PNR_REPORT_STAGE)
write_verilog $::env(RESULTS_DIR)/$::env(PNR_REPORT_STAGE).v -remove_cells [find_physical_only_masters]
