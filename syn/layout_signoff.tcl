set report $::env(REPORTS_DIR)/6_signoff.rpt
set channel [open $report w]

# CELLS AND ROUTED NETS
set cells 0
foreach inst [[ord::get_db_block] getInsts] {
  if {![regexp {^(TAPCELL|FILLER|DECAP)} [[$inst getMaster] getName]]} {
    incr cells
  }
}
set nets 0
set unrouted 0
foreach net [[ord::get_db_block] getNets] {
  if {[$net getSigType] in {POWER GROUND}} {
    continue
  }
  if {[llength [$net getITerms]] + [llength [$net getBTerms]] < 2} {
    continue
  }
  incr nets
  if {[$net getWire] eq "NULL"} {
    incr unrouted
  }
}
puts $channel "cells $cells"
puts $channel "signal_nets $nets"
puts $channel "unrouted_nets $unrouted"
close $channel

# ROUTER DRC ON THE FINAL LAYOUT
drt::check_drc -output_file $::env(REPORTS_DIR)/6_drc.rpt

# WORST PATHS AT EACH CORNER
foreach corner $::env(CORNERS) {
  foreach {check delay} {setup max hold min} {
    set channel [open $report a]
    puts $channel "\n== corner $corner $check"
    close $channel
    report_checks -corner $corner -path_delay $delay -format full -digits 1 >> $report
  }
}
