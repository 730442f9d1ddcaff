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

# Read the file list, defines and nested lists included
proc read_file_list {path} {
  set base [file dirname [file normalize $path]]
  set channel [open $path r]
  set lines [split [read $channel] "\n"]
  close $channel
  set files {}
  set defines {}
  foreach line $lines {
    set line [string trim $line]
    if {$line eq "" || [string match "//*" $line] || [string match "#*" $line]} {
      continue
    }
    if {[string match "+define+*" $line]} {
      foreach name [lrange [split $line +] 2 end] {
        if {$name ne ""} {
          lappend defines $name
        }
      }
    } elseif {[regexp {^-F\s+(\S+)$} $line -> nested]} {
      lassign [read_file_list [file join $base $nested]] nested_files nested_defines
      lappend files {*}$nested_files
      lappend defines {*}$nested_defines
    } elseif {[regexp {^[-+]} $line]} {
      error "pnr synth: $path: line not understood: $line"
    } else {
      lappend files [file join $base $line]
    }
  }
  return [list $files $defines]
}

# Slow corner libraries, macros last because the first library sets the units
set platform_dir $env(FLOW_HOME)/platforms/asap7
set lib_dir $platform_dir/lib/NLDM
set macros {fakeram7_2048x39 fakeram7_256x256 fakeram7_64x256 fakeram7_256x34 fakeram7_256x32 fakeram7_128x64
  fakeregfile_128x64 fakeregfile_64x64}
set libs [list \
  $lib_dir/asap7sc7p5t_AO_RVT_SS_nldm_211120.lib.gz \
  $lib_dir/asap7sc7p5t_INVBUF_RVT_SS_nldm_220122.lib.gz \
  $lib_dir/asap7sc7p5t_OA_RVT_SS_nldm_211120.lib.gz \
  $lib_dir/asap7sc7p5t_SEQ_RVT_SS_nldm_220123.lib \
  $lib_dir/asap7sc7p5t_SIMPLE_RVT_SS_nldm_211120.lib.gz]
set lefs [list \
  $platform_dir/lef/asap7_tech_1x_201209.lef \
  $platform_dir/lef/asap7sc7p5t_28_R_1x_220121a.lef]
foreach macro $macros {
  lappend libs $lib_dir/$macro.lib
  lappend lefs $platform_dir/lef/$macro.lef
}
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
