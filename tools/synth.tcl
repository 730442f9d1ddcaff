# Synthesis at the slow corner

if {[llength $argv] < 7} {
  puts stderr "synth: expected TOP FILE_LIST SDC OUT_DIR RESET THREADS UNIT_MODULES..."
  exit 2
}
lassign $argv top file_list sdc_file out_dir reset_input threads
set unit_modules [lrange $argv 6 end]

proc value_or {figures key default} {
  if {[dict exists $figures $key]} {
    return [dict get $figures $key]
  }
  return $default
}

proc progress {text} {
  puts "synth: $text"
  flush stdout
}

# Read the shared helpers, the file list reader and the slow corner libraries
source [file join [file dirname [file normalize [info script]]] synth_common.tcl]

progress "reading [llength $libs] libraries and [llength $lefs] LEF files"
read_liberty $libs
read_lef $lefs

# Bar the cells that the layout flow bars
set_dont_use {*x1p*_ASAP7* *xp*_ASAP7* SDF* ICG*}

# Read the design
lassign [read_file_list $file_list] files defines
progress "reading [llength $files] sources of $top from $file_list (defines: [join $defines {, }])"
set read_options [list -top $top]
foreach name $defines {
  lappend read_options -define $name
}
read_rtl {*}$read_options $files

# Keep each unit as a module so that its figures can be reported
set_keep_hierarchy {*}$unit_modules
set_reset_inputs $reset_input
set_design_rules -same_polarity
set_thread_count $threads

# Buffer nets to four or more data pins here, so that the slack of each unit is not set by
# unbuffered nets that the layout would repair anyway. Aim at 85% of the period, because gatesyn
# otherwise trades all time that its estimate of the repaired layout leaves for area, and builds
# slow adders whose paths miss the clock before repair.
set_layout_estimate -figures {pin_trees 4 aim 0.85}

progress "reading constraints $sdc_file"
read_sdc $sdc_file

progress "synthesizing with $threads threads"
set start [clock seconds]
synthesize
progress "synthesized in [expr {[clock seconds] - $start}] s"

# Write the netlist and the tool reports
file mkdir $out_dir
write_netlist $out_dir/$top.v
report_results > $out_dir/results.rpt
report_cell_usage > $out_dir/cells.rpt
report_estimate -path_count 4 > $out_dir/estimate.rpt
progress "wrote $out_dir/$top.v"

# Group a full name by its unit instance
proc unit_of {name} {
  set parts [split $name /]
  if {[llength $parts] < 2} {
    return top
  }
  return [lindex $parts 0]
}

# Count cells, area, flops and macros by unit
progress "counting cells by unit"
set units {}
set figures {}
foreach cell [get_cells -hierarchical *] {
  set unit [unit_of [get_full_name $cell]]
  if {$unit ni $units} {
    lappend units $unit
  }
  dict incr figures $unit,cells
  dict set figures $unit,area [expr {[value_or $figures $unit,area 0.0] + [get_property $cell area]}]
  if {[get_property $cell is_macro]} {
    dict incr figures $unit,macros
  }
}
foreach cell [all_registers -cells] {
  if {![get_property $cell is_macro]} {
    dict incr figures [unit_of [get_full_name $cell]],flops
  }
}

# Find the worst setup slack of each unit and of each register group
progress "timing endpoints by unit"
set endpoints [concat [all_registers -data_pins] [all_outputs]]
set groups {}
foreach pin $endpoints {
  set slack [get_property $pin slack_max]
  if {$slack >= 1e29} {
    continue
  }
  set name [get_full_name $pin]
  set unit [unit_of $name]
  if {![dict exists $figures $unit,slack] || $slack < [dict get $figures $unit,slack]} {
    dict set figures $unit,slack $slack
    dict set figures $unit,pin $pin
  }
  regsub {\$[^/]*/[A-Za-z_]+$} $name {} signal
  regsub -all {\[[0-9]+\]} $signal {[*]} group
  if {![dict exists $groups $group] || $slack < [lindex [dict get $groups $group] 0]} {
    dict set groups $group [list $slack $pin]
  }
}

# Take the worst estimate of the layout from the estimate report. Its slacks count against the
# aimed share of the period, so the unused share is added back for the slack at the clock.
set channel [open $out_dir/estimate.rpt r]
set estimate_text [read $channel]
close $channel
set aimed_slack none
foreach {match value} [regexp -all -inline {slack (-?[0-9.]+)} $estimate_text] {
  if {$aimed_slack eq "none" || $value < $aimed_slack} {
    set aimed_slack $value
  }
}
set aim_unused 0.0
regexp {of which the aim leaves (-?[0-9.]+) unused} $estimate_text match aim_unused
if {$aimed_slack eq "none"} {
  set estimate_slack none
} else {
  set estimate_slack [format %.1f [expr {$aimed_slack + $aim_unused}]]
}

# Write the table by unit
set channel [open $out_dir/units.rpt w]
puts $channel [format "%-12s %10s %12s %9s %7s %10s" unit cells area_um2 flops macros slack_ps]
set total_cells 0
set total_area 0.0
set total_flops 0
set total_macros 0
foreach unit $units {
  set cells [value_or $figures $unit,cells 0]
  set area [value_or $figures $unit,area 0.0]
  set flops [value_or $figures $unit,flops 0]
  set macro_count [value_or $figures $unit,macros 0]
  set slack [value_or $figures $unit,slack none]
  if {$slack ne "none"} {
    set slack [format %.1f $slack]
  }
  puts $channel [format "%-12s %10d %12.1f %9d %7d %10s" $unit $cells $area $flops $macro_count $slack]
  incr total_cells $cells
  set total_area [expr {$total_area + $area}]
  incr total_flops $flops
  incr total_macros $macro_count
}
set worst_slack [worst_slack -max]
puts $channel [format "%-12s %10d %12.1f %9d %7d %10.1f" total $total_cells $total_area $total_flops $total_macros $worst_slack]
close $channel

# Write the summary before the path reports, which take long on the large build
set channel [open $out_dir/summary.txt w]
puts $channel "top: $top"
puts $channel "cells: $total_cells"
puts $channel "area_um2: [format %.1f $total_area]"
puts $channel "flops: $total_flops"
puts $channel "macros: $total_macros"
puts $channel "estimate_slack_ps: $estimate_slack"
puts $channel "estimate_aimed_slack_ps: $aimed_slack"
puts $channel "unrepaired_slack_ps: [format %.1f $worst_slack]"
close $channel
progress "wrote units.rpt and summary.txt in $out_dir"

# Write one path to its own report and return its start point
proc report_path {pin file} {
  report_checks -to $pin > $file
  set path_channel [open $file r]
  set path_text [read $path_channel]
  close $path_channel
  set start_point unknown
  regexp {Startpoint ([^,[:space:]]+)} $path_text match start_point
  return $start_point
}

# Report the worst path of each unit, then list the ten worst register groups by end point
set ranked [lsort -real -index 1 [lmap {group entry} $groups {list $group [lindex $entry 0] [lindex $entry 1]}]]
set channel [open $out_dir/worst_paths.rpt w]
puts $channel [format "%-12s %10s  %s" unit slack_ps "start -> end"]
foreach unit $units {
  if {![dict exists $figures $unit,pin]} {
    continue
  }
  set pin [dict get $figures $unit,pin]
  set start_point [report_path $pin $out_dir/unit_$unit.rpt]
  puts $channel [format "%-12s %10.1f  %s -> %s" $unit [dict get $figures $unit,slack] $start_point \
    [get_full_name $pin]]
}
puts $channel ""
puts $channel [format "%-12s %10s  %s" rank slack_ps "end"]
set rank 0
foreach entry [lrange $ranked 0 9] {
  lassign $entry group slack pin
  incr rank
  puts $channel [format "%-12d %10.1f  %s" $rank $slack [get_full_name $pin]]
}
close $channel
progress "wrote worst_paths.rpt in $out_dir"

# Report the worst path from the reset synchronizer and tree, which is timed as any other path
set reset_patterns {}
if {[info exists env(SYNTH_RESET_CELLS)]} {
  set reset_patterns $env(SYNTH_RESET_CELLS)
}
if {[llength $reset_patterns] > 0} {
  set reset_cells [get_cells -hierarchical $reset_patterns]
  if {[llength $reset_cells] == 0} {
    puts stderr "synth: no reset register matches $reset_patterns"
    exit 1
  }
  report_checks -from $reset_cells > $out_dir/reset_paths.rpt
  set channel [open $out_dir/reset_paths.rpt r]
  set reset_text [read $channel]
  close $channel
  if {![regexp {slack (-?[0-9.]+)} $reset_text match reset_slack]} {
    puts stderr "synth: reset_paths.rpt gives no slack"
    exit 1
  }
  set channel [open $out_dir/summary.txt a]
  puts $channel "reset_registers: [llength $reset_cells]"
  puts $channel "reset_slack_ps: [format %.1f $reset_slack]"
  close $channel
  progress "wrote reset_paths.rpt in $out_dir, [llength $reset_cells] reset registers"
}


if {$estimate_slack eq "none"} {
  puts stderr "synth: no timed path in the estimate report"
  exit 1
}
# Judge both figures, because every path must meet the clock before repair as well as after it
set missed 0
if {$worst_slack < 0} {
  puts stderr "synth: the clock is missed by [format %.1f [expr {-$worst_slack}]] ps before repair"
  set missed 1
} else {
  progress "clock met with [format %.1f $worst_slack] ps to spare before repair"
}
if {$estimate_slack < 0} {
  puts stderr "synth: the clock is missed by [expr {-$estimate_slack}] ps by the estimate of the layout"
  set missed 1
} else {
  progress "clock met with $estimate_slack ps to spare by the estimate of the layout"
}
if {$missed} {
  exit 1
}
