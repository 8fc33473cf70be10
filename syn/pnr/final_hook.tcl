# after the final extraction: figures from the routed layout
source [file join [file dirname [info script]] corners.tcl]
write_layout_summary 6_final
write_port_clock_report 6_final
