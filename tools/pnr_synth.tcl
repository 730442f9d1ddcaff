# Synthesis of one layout unit

if {[llength $argv] < 6 || [llength $argv] > 7} {
  puts stderr "pnr synth: expected TOP FILE_LIST SDC OUT_DIR RESET THREADS \[no_stages\] (RESET - for none)"
  exit 2
}
lassign $argv top file_list sdc_file out_dir reset_input threads stages_option

proc progress {text} {
  puts "pnr synth: $text"
  flush stdout
}

# Read the shared helpers, the file list reader and the slow corner libraries
source [file join [file dirname [file normalize [info script]]] synth_common.tcl]

read_liberty $libs
read_lef $lefs
set_dont_use {*x1p*_ASAP7* *xp*_ASAP7* SDF* ICG*}

# Read the design
lassign [read_file_list $file_list] files defines
progress "reading [llength $files] sources of $top from $file_list (defines: [join $defines {, }])"
set read_options [list -top $top]
foreach name $defines {
  lappend read_options -define $name
}
read_rtl {*}$read_options $files

# Keep registers as written, so that the layout netlist can be proved against the source
if {$reset_input ne "-"} {
  set_reset_inputs $reset_input
}
set_design_rules -same_polarity
set_thread_count $threads
set_layout_estimate -figures {pin_trees 4 aim 0.85}
read_sdc $sdc_file

progress "synthesizing with $threads threads"
set start [clock seconds]
file mkdir $out_dir
if {$stages_option eq "no_stages"} {
  synthesize
} else {
  synthesize -stages $out_dir/stages
}
progress "synthesized in [expr {[clock seconds] - $start}] s"

write_netlist $out_dir/$top.v
report_cell_usage > $out_dir/cells.rpt
progress "wrote $out_dir/$top.v, worst setup slack before layout [format %.1f [worst_slack -max]] ps"
