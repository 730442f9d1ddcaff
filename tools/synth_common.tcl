# Synthesis helpers shared by the synthesis and layout scripts

# Collect sources and defines from the file list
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
      error "$path: line not understood: $line"
    } else {
      lappend files [file join $base $line]
    }
  }
  return [list $files $defines]
}

# Libraries of the slow corner, macros last because the first library sets the units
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

