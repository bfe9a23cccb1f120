lassign $argv top file_list out threads
set units [lrange $argv 4 end]
set lib_dir $env(FLOW_HOME)/platforms/asap7/lib/NLDM

# slow corner cells, memory macros last
foreach name {AO_RVT_SS_nldm_211120.lib.gz INVBUF_RVT_SS_nldm_220122.lib.gz
    OA_RVT_SS_nldm_211120.lib.gz SEQ_RVT_SS_nldm_220123.lib SIMPLE_RVT_SS_nldm_211120.lib.gz} {
  read_liberty $lib_dir/asap7sc7p5t_$name
}
foreach name {fakeram7_256x256 fakeregfile_128x64 fakeregfile_64x64} {
  read_liberty $lib_dir/$name.lib
}
set_dont_use {*x1p*_ASAP7* *xp*_ASAP7*}

# file list
proc read_list {path} {
  set channel [open $path]
  set lines [split [read $channel] "\n"]
  close $channel
  foreach line $lines {
    set line [string trim $line]
    if {$line eq ""} {
      continue
    } elseif {[string match "+incdir+*" $line]} {
      read_rtl -include [string range $line 8 end]
    } elseif {[string match "-f *" $line]} {
      read_list [string trim [string range $line 2 end]]
    } else {
      read_rtl $line
    }
  }
}

set_thread_count $threads
set_design_rules -same_polarity
if {[llength $units] > 0} {
  set_keep_hierarchy {*}$units
}
read_rtl -top $top
read_list $file_list
read_sdc syn/constraints.sdc

synthesize
write_netlist $out.v
report_results
report_estimate -path_count 1
report_cell_usage
