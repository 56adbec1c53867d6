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
set async_pins [llength [all_registers -async_pins]]
puts $channel "cells $cells"
puts $channel "signal_nets $nets"
puts $channel "unrouted_nets $unrouted"
puts $channel "async_pins $async_pins"
close $channel

# ROUTER DRC ON THE FINAL LAYOUT
drt::check_drc -output_file $::env(REPORTS_DIR)/6_drc.rpt

# WORST PATHS AT EACH CORNER
# Recovery and removal checks form the path group asynchronous, which is reported apart from the
# data paths.
set data_groups {}
foreach group [sta::path_group_names] {
  if {$group ni {asynchronous unconstrained}} {
    lappend data_groups $group
  }
}
foreach corner $::env(CORNERS) {
  foreach {check delay} {setup max hold min recovery max removal min} {
    set channel [open $report a]
    puts $channel "\n== corner $corner $check"
    if {$check in {recovery removal} && $async_pins == 0} {
      puts $channel "no asynchronous pin"
      close $channel
      continue
    }
    close $channel
    if {$check in {recovery removal}} {
      set groups asynchronous
    } else {
      set groups $data_groups
    }
    report_checks -corner $corner -path_delay $delay -path_group $groups -format full -digits 1 \
      >> $report
  }
}
