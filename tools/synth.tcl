# gatesyn script: synthesis of one top at the ASAP7 slow corner, with reports
# usage: gatesyn tools/synth.tcl TOP OUT_DIR SDC FILE_LIST LIB_DIR THREADS [NAME=VALUE ..]

lassign $argv top out_dir sdc file_list lib_dir threads
set parameters [lrange $argv 6 end]

# slow corner cells as the flow's WC corner takes them, RVT
set cell_libs {
  asap7sc7p5t_AO_RVT_SS_nldm_211120.lib.gz
  asap7sc7p5t_INVBUF_RVT_SS_nldm_220122.lib.gz
  asap7sc7p5t_OA_RVT_SS_nldm_211120.lib.gz
  asap7sc7p5t_SEQ_RVT_SS_nldm_220123.lib
  asap7sc7p5t_SIMPLE_RVT_SS_nldm_211120.lib.gz
}

# macros last: their files are in nanoseconds and the first file sets the unit
set macro_libs [lsort [concat \
  [glob -directory $lib_dir fakeram7_*.lib] \
  [glob -directory $lib_dir fakeregfile_*.lib]]]

foreach lib $cell_libs {
  read_liberty [file join $lib_dir $lib]
}
foreach lib $macro_libs {
  read_liberty $lib
}
read_lef -tech [file join $lib_dir .. .. lef asap7_tech_1x_201209.lef]

# the flow's own don't-use list for the platform
set_dont_use {*x1p*_ASAP7* *xp*_ASAP7* SDF* ICG*}

set_thread_count $threads

# a file list holds one source a line, with // or # comments
set sources {}
set list_file [open $file_list r]
foreach line [split [read $list_file] "\n"] {
  regsub {(//|#).*$} $line {} line
  foreach word $line {
    lappend sources $word
  }
}
close $list_file

set rtl_options [list -top $top -ignore_assertions]
foreach parameter $parameters {
  lappend rtl_options -parameter $parameter
}

# a larger limit serves only to time a unit whose array is still too large for the flow
if {[info exists env(SYNTH_MEMORY_BITS)]} {
  set_memory_limit $env(SYNTH_MEMORY_BITS)
}

# eqcheck pairs every macro of the reference at its pins, so a build that it
# checks keeps the macros whose outputs synthesis finds unobserved
if {[info exists env(SYNTH_STAGES)] && $env(SYNTH_STAGES) ne ""} {
  set_design_rules -same_polarity -keep_macros
} else {
  set_design_rules -same_polarity
}
set_reset_inputs i_rst_n

# modules kept whole with the ports of the text, so that each can be checked alone
if {[info exists env(SYNTH_KEEP)] && $env(SYNTH_KEEP) ne ""} {
  set_keep_hierarchy -ports {*}$env(SYNTH_KEEP)
}
read_rtl {*}$rtl_options {*}$sources
read_sdc $sdc

# the inner stages guide the equivalence check of the routed netlist
if {[info exists env(SYNTH_STAGES)] && $env(SYNTH_STAGES) ne ""} {
  synthesize -stages $env(SYNTH_STAGES)
} else {
  synthesize
}

file mkdir $out_dir

write_netlist [file join $out_dir $top.v]

report_results > [file join $out_dir results.rpt]
report_design_area > [file join $out_dir area.rpt]
report_cell_usage > [file join $out_dir cells.rpt]
report_worst_slack -max -as_given > [file join $out_dir slack.rpt]
report_tns -max -as_given >> [file join $out_dir slack.rpt]
report_checks -path_count 20 -as_given > [file join $out_dir paths.rpt]
report_checks -path_count 200 -format end -as_given > [file join $out_dir ends.rpt]
report_estimate -path_count 4 > [file join $out_dir estimate.rpt]
report_memories > [file join $out_dir memories.rpt]

# macros by array: the wrapper instance above its generate blocks names the array
set arrays [dict create]
foreach cell [get_cells -hierarchical -quiet -filter "is_macro == true" *] {
  set name [get_full_name $cell]
  regsub {\.g_macros\..*$} $name {} array
  dict lappend arrays "$array [get_property $cell ref_name]" $name
}
set channel [open [file join $out_dir macros.rpt] w]
puts $channel [format "%-60s %-20s %s" array macro count]
foreach key [lsort [dict keys $arrays]] {
  lassign $key array macro
  puts $channel [format "%-60s %-20s %d" $array $macro [llength [dict get $arrays $key]]]
}
close $channel

# Worst setup slack under ideal timing by instance: endpoints are register
# data pins and macro inputs, grouped by the first instance level (units) and
# by the instance that holds them with generate indices folded (instances).
# Where a name has no instance level the endpoint belongs to the top itself.
set endpoints [all_registers -data_pins]
foreach cell [get_cells -hierarchical -quiet -filter "is_macro == true" *] {
  foreach pin [get_pins -quiet -of_objects $cell -filter "direction == input"] {
    if {![get_property $pin is_register_clock]} {
      lappend endpoints $pin
    }
  }
}
set unit_worst [dict create]
set instance_worst [dict create]
foreach pin $endpoints {
  set slack [get_property $pin slack_max]
  if {$slack >= 1e29} {
    continue
  }
  regsub {/[^/]*$} [get_full_name $pin] {} cell_name
  set levels [split $cell_name .]
  set unit "(top)"
  set holder "(top)"
  if {[llength $levels] > 1 && [string match u_* [lindex $levels 0]]} {
    set unit [lindex $levels 0]
    set last 0
    for {set index 0} {$index < [llength $levels] - 1} {incr index} {
      if {[string match u_* [lindex $levels $index]]} {
        set last $index
      }
    }
    regsub -all {\[[0-9]+\]} [join [lrange $levels 0 $last] .] {[*]} holder
  }
  foreach {table key} [list unit_worst $unit instance_worst $holder] {
    if {![dict exists [set $table] $key] || $slack < [lindex [dict get [set $table] $key] 0]} {
      dict set $table $key [list $slack $pin]
    }
  }
}

proc write_worst {channel title worst} {
  puts $channel [format "%-64s %10s  %s" $title slack "worst endpoint"]
  set rows {}
  dict for {key value} $worst {
    lassign $value slack pin
    lappend rows [list $key $slack [get_full_name $pin]]
  }
  foreach row [lsort -real -index 1 $rows] {
    puts $channel [format "%-64s %10.1f  %s" {*}$row]
  }
}

set channel [open [file join $out_dir units.rpt] w]
write_worst $channel unit $unit_worst
puts $channel ""
write_worst $channel instance $instance_worst
close $channel

# the worst path into each unit, for its depth and fan-out
set channel [open [file join $out_dir unit_paths.rpt] w]
close $channel
dict for {unit value} $unit_worst {
  report_checks -to [lindex $value 1] -as_given >> [file join $out_dir unit_paths.rpt]
}

# summary: size, slack by the layout estimate and by ideal timing, latest paths
proc read_lines {file_name} {
  set channel [open $file_name r]
  set lines [split [read $channel] "\n"]
  close $channel
  return $lines
}

# only the top's section: the estimates of kept modules time their own ports
# against budgets of their own
set paths {}
set in_top 0
foreach line [read_lines [file join $out_dir estimate.rpt]] {
  if {[regexp {^Module (\S+):} $line -> module]} {
    set in_top [expr {$module eq $top}]
  }
  if {$in_top && [regexp {^Path from (\S+) to (\S+): .*, slack (\S+)$} $line -> from to slack]} {
    lappend paths [list $slack $from $to]
  }
}
set paths [lsort -real -index 0 $paths]

set channel [open [file join $out_dir summary.rpt] w]
puts $channel "top $top"
foreach line [read_lines [file join $out_dir results.rpt]] {
  if {[regexp {^(cells|registers|area) } $line]} {
    puts $channel $line
  }
}
if {[llength $paths] > 0} {
  puts $channel "worst slack by the layout estimate [lindex $paths 0 0]"
}
puts $channel [format "worst slack under ideal clock and unbuffered nets %.1f" [worst_slack -max -as_given]]
puts $channel "latest paths by the layout estimate (slack, start, end):"
foreach path [lrange $paths 0 11] {
  puts $channel [format "  %9.1f  %s -> %s" {*}$path]
}
close $channel
