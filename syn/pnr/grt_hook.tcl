# after global route: figures, and the netlist for checks when the flow stops here
source [file join [file dirname [info script]] corners.tcl]
write_layout_summary 5_1_grt
write_verilog $::env(RESULTS_DIR)/5_1_grt.v -remove_cells [find_physical_only_masters]
