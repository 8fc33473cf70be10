# per-corner timing, size and macro figures of the loaded layout, written
# beside the flow's own reports as the reports of the given stage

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
  close $channel

  # The worst paths at each corner for the record, with the worst from an
  # input port and to an output port, which show the launch and capture
  # times that the port constraints give. A rerun of the stage starts the file afresh.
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

  write_port_hold_summary $stage
}

# Port hold at BC against the tree as built. The constraints give the port
# clock the WC insertion delay as source latency, and the BC tree is shorter,
# which hides a real input hold violation at BC. The port clock is set to the
# earliest BC arrival at the sequential clock pins for the input check and to
# the latest for the output check, then put back. On an error the lines are
# left out, which fails the report reader, and the layout goes on.

proc write_port_hold_summary {stage} {
  set corner BC
  set block_clock clk
  set port_clock clk_io
  if {[lsearch -exact $::env(CORNERS) $corner] < 0
      || ![llength [get_clocks -quiet $block_clock]] || ![llength [get_clocks -quiet $port_clock]]} {
    puts "port hold at $corner not checked: no corner $corner, clock $block_clock or clock $port_clock"
    return
  }

  if {[catch {latency_commands $port_clock source} saved]} {
    puts "port hold at $corner not checked: $saved"
    return
  }
  set status [catch {port_hold_slacks $stage $corner $block_clock $port_clock} figures]
  unset_clock_latency -source [get_clocks $port_clock]
  foreach command $saved {
    uplevel #0 $command
  }
  set restored [latency_commands $port_clock source]
  if {$restored ne $saved} {
    error "source latency of $port_clock not restored: $restored in place of $saved"
  }
  if {$status} {
    puts "port hold at $corner not checked: $figures"
    return
  }

  set channel [open [file join $::env(REPORTS_DIR) ${stage}_summary.rpt] a]
  foreach {key value} $figures {
    puts $channel [format "%s %s %.2f" $key $corner $value]
  }
  close $channel
}

# the source or network latency commands of a clock, as the constraints hold them
proc latency_commands {clock_name kind} {
  set channel [file tempfile sdc_name .sdc]
  close $channel
  write_sdc $sdc_name
  set channel [open $sdc_name]
  set lines [split [read $channel] "\n"]
  close $channel
  file delete $sdc_name

  set commands {}
  foreach line $lines {
    if {[regexp {^set_clock_latency (-source )?.*\[get_clocks \{(\S+)\}\]$} $line -> source name]
        && $name eq $clock_name && ($source ne "") == ($kind eq "source")} {
      lappend commands $line
    }
  }
  return $commands
}

proc port_hold_slacks {stage corner block_clock port_clock} {
  if {[get_property [get_clocks $block_clock] is_propagated]} {
    lassign [tree_insertion $corner $block_clock] early late
  } else {
    lassign [ideal_insertion $block_clock] early late
  }

  # worst input path on the earliest arrival, worst output path on the latest
  set paths_name [file join $::env(REPORTS_DIR) ${stage}_paths.rpt]
  set_clock_latency -source $early [get_clocks $port_clock]
  set input_slack [worst_path_slack [find_timing_paths -from [all_inputs -no_clocks] -path_delay min -scenes $corner]]
  append_line $paths_name "input hold at $corner with $port_clock source latency $early"
  report_checks -path_delay min -scenes $corner -from [all_inputs -no_clocks] >> $paths_name
  set_clock_latency -source $late [get_clocks $port_clock]
  set output_slack [worst_path_slack [find_timing_paths -to [all_outputs] -path_delay min -scenes $corner]]
  append_line $paths_name "output hold at $corner with $port_clock source latency $late"
  report_checks -path_delay min -scenes $corner -to [all_outputs] >> $paths_name

  return [list insertion_early $early insertion_late $late \
    input_hold_slack $input_slack output_hold_slack $output_slack]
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

# Before the tree the clock latency report gives zero, so the ideal latency
# of the constraints stands in for the insertion delay, which leaves the
# port timing as the constraints give it.
proc ideal_insertion {block_clock} {
  set values {}
  foreach command [latency_commands $block_clock network] {
    if {![regexp {\s(-?[0-9.]+) \[get_clocks} $command -> value]} {
      error "no latency in $command"
    }
    lappend values $value
  }
  if {![llength $values]} {
    return {0.0 0.0}
  }
  return [list [tcl::mathfunc::min {*}$values] [tcl::mathfunc::max {*}$values]]
}

proc worst_path_slack {paths} {
  if {![llength $paths]} {
    error "no timed path"
  }
  set slacks {}
  foreach path $paths {
    lappend slacks [get_property $path slack]
  }
  return [tcl::mathfunc::min {*}$slacks]
}

proc append_line {file_name text} {
  set channel [open $file_name a]
  puts $channel $text
  close $channel
}
