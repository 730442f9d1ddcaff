# Sign-off figures of a routed unit

set report_file $::env(REPORTS_DIR)/6_signoff.rpt
set channel [open $report_file w]

# Write the worst slacks of each corner, setup and hold apart
foreach corner $::env(CORNERS) {
  foreach {check delay} {setup max hold min} {
    set paths [find_timing_paths -path_delay $delay -corner $corner -group_path_count 1 -sort_by_slack]
    if {[llength $paths] == 0} {
      puts $channel "corner $corner $check none"
      continue
    }
    set slack [[lindex $paths 0] slack]
    puts $channel [format "corner %s %s %.2f" $corner $check [sta::time_sta_ui $slack]]
  }
}

# Count signal nets with two or more pins, and those without a routed wire
set block [ord::get_db_block]
set signal_nets 0
set unrouted_nets 0
foreach net [$block getNets] {
  if {[$net getSigType] in {POWER GROUND}} {
    continue
  }
  if {[llength [$net getITerms]] + [llength [$net getBTerms]] < 2} {
    continue
  }
  incr signal_nets
  if {[$net getWire] eq "NULL"} {
    incr unrouted_nets
    puts $channel "unrouted [$net getName]"
  }
}
puts $channel "nets $signal_nets unrouted $unrouted_nets"

# Count cells and area, fill and taps left out
set cells 0
set area 0.0
foreach inst [$block getInsts] {
  set master [$inst getMaster]
  if {[$master isFiller] || [string match TAPCELL* [$master getName]]} {
    continue
  }
  incr cells
  set area [expr {$area + [$master getWidth] * [$master getHeight]}]
}
set dbu [$block getDbUnitsPerMicron]
puts $channel [format "cells %d area %.1f" $cells [expr {$area / ($dbu * $dbu)}]]
close $channel
puts "Sign-off figures written to $report_file"
