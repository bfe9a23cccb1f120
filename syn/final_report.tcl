# worst paths of each corner, the worst release of reset (recovery and removal) at each corner,
# and nets that the router left open
set corner_report $::env(REPORTS_DIR)/6_corners.rpt
set channel [open $corner_report w]
close $channel

foreach corner $::env(CORNERS) {
  foreach delay {max min} {
    set channel [open $corner_report a]
    puts $channel "corner $corner $delay"
    close $channel
    report_checks -path_delay $delay -corner $corner -digits 2 >> $corner_report
    set channel [open $corner_report a]
    puts $channel "reset $corner $delay"
    close $channel
    report_checks -from [get_ports rst_n] -path_delay $delay -corner $corner -digits 2 >> $corner_report
  }
}

set open_nets 0
foreach net [[ord::get_db_block] getNets] {
  if {[$net getSigType] in {POWER GROUND}} {
    continue
  }
  if {[llength [$net getITerms]] + [llength [$net getBTerms]] < 2} {
    continue
  }
  if {[$net getWire] eq "NULL"} {
    incr open_nets
  }
}
set channel [open $corner_report a]
puts $channel "unrouted nets $open_nets"
close $channel
