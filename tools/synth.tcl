# ARGUMENTS
set usage "gatesyn tools/synth.tcl -top T -files LIST -sdc FILE -out DIR\
 \[-lib FILE ..\] \[-lef FILE ..\] \[-include DIR ..\] \[-param NAME=VALUE ..\]\
 \[-dont_use PATTERN ..\] \[-threads N\] \[-paths N\] \[-group_margin PS\] \[-stages DIR\] \[-keep MODULE ..\]"
set top ""
set file_list ""
set sdc ""
set out ""
set libs {}
set lefs {}
set includes {}
set params {}
set dont_use {}
set threads 1
set path_count 10
set group_limit 100000
set group_margin 150
set stages ""
set keep {}

if {[llength $argv] % 2 != 0} {
  puts stderr "synth: odd number of words\n$usage"
  exit 2
}
foreach {key value} $argv {
  switch -- $key {
    -top { set top $value }
    -files { set file_list $value }
    -sdc { set sdc $value }
    -out { set out $value }
    -lib { lappend libs $value }
    -lef { lappend lefs $value }
    -include { lappend includes $value }
    -param { lappend params $value }
    -dont_use { lappend dont_use $value }
    -threads { set threads $value }
    -paths { set path_count $value }
    -group_margin { set group_margin $value }
    -stages { set stages $value }
    -keep { lappend keep $value }
    default {
      puts stderr "synth: unknown word $key\n$usage"
      exit 2
    }
  }
}
foreach {name value} [list -top $top -files $file_list -sdc $sdc -out $out] {
  if {$value eq ""} {
    puts stderr "synth: $name is missing\n$usage"
    exit 2
  }
}
if {[llength $libs] == 0} {
  puts stderr "synth: no library given\n$usage"
  exit 2
}

# INPUTS MUST EXIST
foreach path [concat $libs $lefs [list $sdc $file_list]] {
  if {![file isfile $path]} {
    puts stderr "synth: $path is missing"
    exit 1
  }
}

# FILE LIST
# Lists hold one source, +incdir+ folder or nested list a line, with // and # comments. Paths count
# from the current folder, and from the list's own folder after -F.
proc read_list {file_list} {
  global sources includes
  set channel [open $file_list r]
  set lines [split [read $channel] "\n"]
  close $channel
  foreach line $lines {
    regsub {(//|#).*$} $line {} line
    set line [string trim $line]
    if {$line eq ""} {
      continue
    }
    if {[regexp {^\+incdir\+(.+?)\+?$} $line -> folder]} {
      lappend includes $folder
    } elseif {[regexp {^-([fF])\s+(\S+)$} $line -> kind nested]} {
      if {$kind eq "F"} {
        set nested [file join [file dirname $file_list] $nested]
      }
      if {![file isfile $nested]} {
        puts stderr "synth: $file_list names $nested, which is missing"
        exit 1
      }
      read_list $nested
    } elseif {[string index $line 0] eq "-" || [string index $line 0] eq "+"} {
      puts stderr "synth: $file_list: cannot use $line"
      exit 1
    } elseif {![file isfile $line]} {
      puts stderr "synth: $file_list names $line, which is missing"
      exit 1
    } elseif {[lsearch -exact $sources $line] < 0} {
      lappend sources $line
    }
  }
}

set sources {}
read_list $file_list
if {[llength $sources] == 0} {
  puts stderr "synth: $file_list names no source"
  exit 1
}

# LIBRARIES
# Standard cells come first because the first library sets the time unit of the constraints.
set_thread_count $threads
foreach lib $libs {
  read_liberty $lib
}
if {[llength $dont_use] > 0} {
  set_dont_use $dont_use
}
if {[llength $lefs] > 0} {
  read_lef {*}$lefs
}

# DESIGN
# A kept module is built in place with the ports of its text, so that a gate-level testbench can
# bind to them.
if {[llength $keep] > 0} {
  set_keep_hierarchy -in_place {*}$keep
}
set read_words [list -top $top]
foreach folder [lsort -unique $includes] {
  lappend read_words -include $folder
}
foreach param $params {
  lappend read_words -parameter $param
}
read_rtl {*}$read_words {*}$sources
set_reset_inputs rst_n

# Registers keep the polarity of the RTL so that the netlist can later be proved equal to it.
set_design_rules -same_polarity

read_sdc $sdc

# The stages guide the equivalence checker from the RTL to this netlist and to its routed copies.
if {$stages eq ""} {
  synthesize
} else {
  synthesize -stages $stages
}
file mkdir $out
write_netlist $out/netlist.v

# REPORTS
report_results > $out/results.txt
report_estimate > $out/estimate.txt
report_cell_usage > $out/cells.txt
report_check_types > $out/design_rules.txt
report_checks -path_count $path_count > $out/paths.txt
report_checks -path_count 500 -format end > $out/endpoints.txt
report_checks -from [all_inputs -no_clocks] -to [all_outputs] -path_count $path_count > $out/through_paths.txt
report_checks -path_count $group_limit -slack_max $group_margin -format end > $out/near.txt

# SUMMARY
# Read back the reports and fail where a figure or a path cannot be found.
proc fail {text} {
  puts stderr "synth: $text"
  exit 1
}

set figures [dict create]
set channel [open $out/results.txt r]
foreach line [split [read $channel] "\n"] {
  foreach {name pattern} {
    cells {^cells ([0-9]+)$}
    registers {^registers ([0-9]+)$}
    area {^area ([0-9.]+)$}
  } {
    if {[regexp $pattern $line -> value]} {
      dict set figures $name $value
    }
  }
}
close $channel
foreach name {cells registers area} {
  if {![dict exists $figures $name]} {
    fail "$out/results.txt gives no $name"
  }
}

set worst [worst_slack]
set total [total_negative_slack]
if {$worst >= 1e29} {
  fail "no path of $top is timed"
}

# Each path of report_checks begins with its end point and slack, then its start point, then one
# line per cell.
proc read_paths {file} {
  set paths {}
  set current {}
  set channel [open $file r]
  foreach line [split [read $channel] "\n"] {
    if {[regexp {^Endpoint (\S+), slack (\S+)$} $line -> endpoint slack]} {
      if {[dict size $current] > 0} {
        lappend paths $current
      }
      set current [dict create end $endpoint slack $slack start "" levels 0]
    } elseif {[regexp {^Startpoint (\S+),} $line -> startpoint]} {
      dict set current start $startpoint
    } elseif {[regexp {^\s*[-0-9.]+\s+[-0-9.]+\s+[\^v].* -> } $line]} {
      dict incr current levels
    }
  }
  if {[dict size $current] > 0} {
    lappend paths $current
  }
  close $channel
  foreach path $paths {
    if {[dict get $path start] eq ""} {
      fail "$file has a path to [dict get $path end] without a start point"
    }
  }
  return $paths
}

proc path_line {kind rank path} {
  return [format "%s %2d slack %9.1f levels %3d from %s to %s" $kind $rank [dict get $path slack] \
      [dict get $path levels] [dict get $path start] [dict get $path end]]
}

set paths [read_paths $out/paths.txt]
if {[llength $paths] < $path_count} {
  fail "$out/paths.txt holds [llength $paths] paths, not $path_count"
}

# Routes from an input straight to an output, if the design has any. A report that fails leaves
# its file empty.
if {[file size $out/through_paths.txt] == 0} {
  fail "$out/through_paths.txt is empty"
}
set through [read_paths $out/through_paths.txt]

# GROUPS
# The end points that fail or meet by less than the margin are grouped by the units of their
# start and end points, up to two levels deep with generate indices dropped, and the worst path of
# each group is reported in full. This shows the groups that lie behind the one worst start point.
proc unit_of {pin} {
  set parts [split [lindex [split $pin /] 0] .]
  set depth [expr {min(2, [llength $parts] - 1)}]
  if {$depth < 1} {
    return "(top)"
  }
  regsub -all {\[[0-9]+\]} [join [lrange $parts 0 [expr {$depth - 1}]] .] {[]} unit
  return $unit
}

# The report holds the single line "no path is found" when every end point meets by more than
# the margin.
set groups [dict create]
set channel [open $out/near.txt r]
set near_text [string trim [read $channel]]
if {$near_text eq "no path is found"} {
  set near_text ""
}
foreach line [split $near_text "\n"] {
  if {[string trim $line] eq ""} {
    continue
  }
  if {![regexp {^Endpoint (\S+), slack (\S+), from (\S+)$} $line -> endpoint slack startpoint]} {
    close $channel
    fail "$out/near.txt has a line that cannot be read: $line"
  }
  set key "[unit_of $startpoint] [unit_of $endpoint]"
  if {![dict exists $groups $key]} {
    dict set groups $key [dict create near 0 failing 0 start $startpoint end $endpoint]
  }
  dict set groups $key near [expr {[dict get $groups $key near] + 1}]
  if {$slack < 0} {
    dict set groups $key failing [expr {[dict get $groups $key failing] + 1}]
  }
}
close $channel

set channel [open $out/group_paths.txt w]
close $channel
dict for {key group} $groups {
  report_checks -from [list [dict get $group start]] -to [list [dict get $group end]] \
      >> $out/group_paths.txt
}
set group_paths [read_paths $out/group_paths.txt]
if {[llength $group_paths] != [dict size $groups]} {
  fail "$out/group_paths.txt holds [llength $group_paths] paths for [dict size $groups] groups"
}
set failing 0
set near 0
dict for {key group} $groups {
  incr failing [dict get $group failing]
  incr near [dict get $group near]
}
set rank 0
set channel [open $out/groups.txt w]
puts $channel [format "%-22s %d" failing_endpoints $failing]
puts $channel [format "%-22s %d" margin_ps $group_margin]
puts $channel [format "%-22s %d" near_endpoints $near]
foreach key [dict keys $groups] path $group_paths {
  incr rank
  puts $channel [format "group %3d failing %5d near %5d slack %9.1f levels %3d from %s to %s" \
      $rank [dict get $groups $key failing] [dict get $groups $key near] [dict get $path slack] \
      [dict get $path levels] [dict get $path start] [dict get $path end]]
}
close $channel

set channel [open $out/summary.txt w]
puts $channel [format "%-22s %s" top $top]
puts $channel [format "%-22s %s" parameters [expr {[llength $params] ? [join $params] : "default"}]]
puts $channel [format "%-22s %.1f" worst_slack_ps $worst]
puts $channel [format "%-22s %.1f" total_negative_ps $total]
puts $channel [format "%-22s %s" cells [dict get $figures cells]]
puts $channel [format "%-22s %s" registers [dict get $figures registers]]
puts $channel [format "%-22s %s" area_um2 [dict get $figures area]]
set rank 0
foreach path $paths {
  incr rank
  puts $channel [path_line path $rank $path]
}
puts $channel [format "%-22s %d" through_paths [llength $through]]
set rank 0
foreach path $through {
  incr rank
  puts $channel [path_line through $rank $path]
}
close $channel
