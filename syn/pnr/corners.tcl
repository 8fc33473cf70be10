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

# Clock pins of the registers, and of the macros apart, each with the arrival
# of the rising edge, which every register and macro samples on: the late one
# at WC and the early one at BC.
proc clock_sink_arrivals {} {
  set registers {}
  set macros {}
  foreach pin [all_registers -clock_pins] {
    set arrival [list $pin [get_property $pin arrival_max_rise] [get_property $pin arrival_min_rise]]
    if {[[[[sta::sta_to_db_pin $pin] getInst] getMaster] isBlock]} {
      lappend macros $arrival
    } else {
      lappend registers $arrival
    }
  }
  if {![llength $registers]} {
    error "no register clock pins"
  }
  return [list $registers $macros]
}

# count, then least, mean and most arrival at WC, then the same at BC
proc arrival_range {arrivals} {
  set range [list [llength $arrivals]]
  foreach index {1 2} {
    set times [lmap arrival $arrivals {lindex $arrival $index}]
    lappend range [tcl::mathfunc::min {*}$times] [expr {[tcl::mathop::+ {*}$times] / [llength $times]}] \
      [tcl::mathfunc::max {*}$times]
  }
  return $range
}

# the register whose clock arrives nearest the registers' mean at both corners
proc mean_register {registers} {
  lassign [arrival_range $registers] count - late_mean - - early_mean
  set best inf
  foreach arrival $registers {
    lassign $arrival pin late early
    set distance [expr {abs($late - $late_mean) / $late_mean + abs($early - $early_mean) / $early_mean}]
    if {$distance < $best} {
      set best $distance
      set nearest $pin
    }
  }
  return $nearest
}

# the port delays as write_sdc gives them
proc port_delay_commands {} {
  set sdc_file [file join $::env(RESULTS_DIR) port_delays.sdc]
  write_sdc $sdc_file
  set channel [open $sdc_file r]
  set lines [split [read $channel] "\n"]
  close $channel
  file delete $sdc_file
  return [lsearch -all -inline -regexp $lines {^set_(input|output)_delay }]
}

# Every port delay on the clock is set again at the same value, counted from
# the clock at the reference pin in place of any reference it had.
proc refer_port_delays {clock reference} {
  set clock_option "-clock \\\[get_clocks \\{?$clock\\}?\\\]"
  set reference_option "-reference_pin \[get_pins {[get_full_name $reference]}\]"
  set reference_option [string map {\\ \\\\ & \\&} $reference_option]
  set commands {}
  foreach command [port_delay_commands] {
    regsub -- {-reference_pin \[get_pins \{[^\}]+\}\] } $command {} command
    if {![regsub -- $clock_option $command "& $reference_option" command]} {
      error "port delay not on clock $clock: $command"
    }
    lappend commands $command
  }
  if {![llength $commands]} {
    error "no port delays on clock $clock"
  }
  unset_input_delay -clock [get_clocks $clock] [all_inputs -no_clocks]
  unset_output_delay -clock [get_clocks $clock] [all_outputs]
  foreach command $commands {
    eval $command
  }
  return [llength $commands]
}

# the one reference pin of every port delay, and the number of delays
proc port_reference {} {
  set references {}
  set unreferred 0
  foreach command [port_delay_commands] {
    if {[regexp {\-reference_pin \[get_pins \{([^\}]+)\}\]} $command -> name]} {
      dict incr references $name
    } else {
      incr unreferred
    }
  }
  if {[dict size $references] != 1 || $unreferred} {
    error "port delays refer to [dict size $references] pins, $unreferred to none"
  }
  set name [lindex [dict keys $references] 0]
  return [list [get_pins $name] [dict get $references $name]]
}

# Insertion delay of the registers and of the macros, the clock at the port
# delays' reference pin and at an earlier one where given, and the worst
# paths of the macros.
proc write_port_clock_report {stage {earlier {}}} {
  lassign [clock_sink_arrivals] registers macros
  set reference [lindex [port_reference] 0]

  set channel [open [file join $::env(REPORTS_DIR) ${stage}_port_clock.rpt] w]
  foreach {kind arrivals} [list registers $registers macros $macros] {
    if {[llength $arrivals]} {
      lassign [arrival_range $arrivals] count late_min late_mean late_max early_min early_mean early_max
      puts $channel [format "%s %d: WC %.1f to %.1f ps, mean %.1f; BC %.1f to %.1f ps, mean %.1f" \
        $kind $count $late_min $late_max $late_mean $early_min $early_max $early_mean]
    }
  }
  foreach {kind pin} [list "port reference" $reference "earlier port reference" $earlier] {
    if {$pin ne ""} {
      puts $channel [format "%s %s: WC %.1f ps, BC %.1f ps" $kind [get_full_name $pin] \
        [get_property $pin arrival_max_rise] [get_property $pin arrival_min_rise]]
    }
  }

  # worst paths that the macros launch and capture, whose clocks the tree
  # does not balance against the registers'
  if {[llength $macros]} {
    set macro_data {}
    foreach pin [all_registers -data_pins] {
      if {[[[[sta::sta_to_db_pin $pin] getInst] getMaster] isBlock]} {
        lappend macro_data $pin
      }
    }
    foreach {direction pins} [list from [lmap arrival $macros {lindex $arrival 0}] to $macro_data] {
      foreach {check corner delay} {setup WC max hold BC min setup BC max hold WC min} {
        set paths [find_timing_paths -$direction $pins -path_delay $delay -scenes $corner -group_path_count 1]
        foreach path $paths {
          puts $channel [format "%s macros %s %s %.1f ps, %s to %s" $direction $check $corner \
            [get_property $path slack] [get_full_name [get_property $path startpoint]] \
            [get_full_name [get_property $path endpoint]]]
        }
      }
    }
  }
  close $channel
}

# Worst setup and hold paths that start at the block's input ports or end at
# its output ports, among this unit's ports, at each corner. The file named by
# BLOCK_PORTS_FILE lists the unit's pins on block ports, one "input NAME" or
# "output NAME" a line; a pin that the netlist lacks is recorded, not skipped.
proc write_block_port_report {stage} {
  set list_file [open $::env(BLOCK_PORTS_FILE) r]
  set lines [split [read $list_file] "\n"]
  close $list_file

  set pins(input) {}
  set pins(output) {}
  set missing {}
  foreach line $lines {
    if {[string trim $line] eq ""} {
      continue
    }
    lassign $line direction name
    if {$direction ni {input output} || [llength $line] != 2} {
      error "$::env(BLOCK_PORTS_FILE): unparsed line: $line"
    }
    set port [get_ports -quiet $name]
    if {$port eq ""} {
      lappend missing $name
    } else {
      lappend pins($direction) $port
    }
  }

  set channel [open [file join $::env(REPORTS_DIR) ${stage}_block_ports.rpt] w]
  puts $channel "block_input_pins [llength $pins(input)]"
  puts $channel "block_output_pins [llength $pins(output)]"
  foreach name $missing {
    puts $channel "missing_pin $name"
  }
  foreach corner $::env(CORNERS) {
    foreach {check delay} {setup max hold min} {
      foreach {direction option} {input from output to} {
        set paths {}
        if {[llength $pins($direction)]} {
          set paths [find_timing_paths -$option $pins($direction) -path_delay $delay -scenes $corner \
            -group_path_count 1]
        }
        # one path a group at most, so the worst is taken over the groups
        set worst {}
        foreach path $paths {
          if {$worst eq "" || [get_property $path slack] < [get_property $worst slack]} {
            set worst $path
          }
        }
        if {$worst ne ""} {
          set path $worst
          puts $channel [format "path %s %s %s %.2f %s %s" $check $direction $corner [get_property $path slack] \
            [get_full_name [get_property $path startpoint]] [get_full_name [get_property $path endpoint]]]
        } else {
          puts $channel "path $check $direction $corner none"
        }
      }
    }
  }
  close $channel
}
