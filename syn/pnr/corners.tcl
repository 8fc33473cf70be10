# per-corner timing, size, macro and routing figures of the loaded layout,
# written beside the flow's own reports as the reports of the given stage

proc write_layout_summary {stage} {
  set file_name [file join $::env(REPORTS_DIR) ${stage}_summary.rpt]
  set channel [open $file_name w]

  # setup at every corner, hold at every corner
  foreach corner $::env(CORNERS) {
    puts $channel [format "setup_slack %s %.2f" $corner [worst_slack -max -corner $corner]]
    puts $channel [format "setup_tns %s %.2f" $corner [total_negative_slack -max -corner $corner]]
    puts $channel [format "hold_slack %s %.2f" $corner [worst_slack -min -corner $corner]]
    puts $channel [format "hold_tns %s %.2f" $corner [total_negative_slack -min -corner $corner]]
  }

  # core area and the share that cells and macros take; taps and fill are
  # left out of the cell count
  set physical_only [find_physical_only_masters]
  set block [ord::get_db_block]
  set core [$block getCoreArea]
  set to_microns [expr {1.0 / [$block getDbUnitsPerMicron]}]
  set core_area [expr {[$core dx] * $to_microns * [$core dy] * $to_microns}]
  set cell_area 0.0
  set macro_count 0
  set cell_count 0
  foreach inst [$block getInsts] {
    set master [$inst getMaster]
    if {[$master isFiller]} {
      continue
    }
    set cell_area [expr {$cell_area + [$master getWidth] * $to_microns * [$master getHeight] * $to_microns}]
    if {[$master isBlock]} {
      incr macro_count
    } elseif {[lsearch -exact $physical_only [$master getName]] < 0} {
      incr cell_count
    }
  }
  puts $channel [format "core_area_um2 %.1f" $core_area]
  puts $channel [format "cell_area_um2 %.1f" $cell_area]
  puts $channel [format "utilization_percent %.1f" [expr {100.0 * $cell_area / $core_area}]]
  puts $channel "macro_count $macro_count"
  puts $channel "cell_count $cell_count"

  # signal nets with two or more pins and no routed wire
  set unrouted 0
  foreach net [$block getNets] {
    if {[$net getSigType] in {POWER GROUND}} {
      continue
    }
    if {[llength [$net getITerms]] + [llength [$net getBTerms]] < 2} {
      continue
    }
    if {[$net getWire] eq "NULL"} {
      incr unrouted
    }
  }
  puts $channel "unrouted_nets $unrouted"
  close $channel

  # The worst paths at each corner for the record, with the worst from an
  # input port and to an output port. A rerun of the stage starts the file afresh.
  set paths_name [file join $::env(REPORTS_DIR) ${stage}_paths.rpt]
  close [open $paths_name w]
  foreach corner $::env(CORNERS) {
    report_checks -path_delay max -scenes $corner -group_path_count 10 -format end >> $paths_name
    report_checks -path_delay min -scenes $corner -group_path_count 10 -format end >> $paths_name
    foreach delay {max min} {
      report_checks -path_delay $delay -scenes $corner -fields {slew cap fanout} >> $paths_name
      report_checks -path_delay $delay -scenes $corner -from [all_inputs -no_clocks] >> $paths_name
      report_checks -path_delay $delay -scenes $corner -to [all_outputs] >> $paths_name
    }
  }
}

# insertion delay at registers and macros, for the rising edge at the pin,
# which every register and macro of the design samples on
proc tree_insertion {corner block_clock} {
  with_output_to_variable latency_report {
    report_clock_latency -scenes $corner -clock [get_clocks $block_clock] -digits 3
  }
  set early {}
  set late {}
  set edge {}
  foreach line [split $latency_report "\n"] {
    if {[regexp {^(rise|fall) -> (rise|fall)$} $line -> source_edge pin_edge]} {
      set edge $pin_edge
    } elseif {$edge eq "rise" && [regexp {^\s*(-?[0-9.]+)\s+(-?[0-9.]+) latency$} $line -> min max]} {
      lappend early $min
      lappend late $max
    }
  }
  if {![llength $early]} {
    error "no clock latency at the registers in:\n$latency_report"
  }
  return [list [tcl::mathfunc::min {*}$early] [tcl::mathfunc::max {*}$late]]
}
