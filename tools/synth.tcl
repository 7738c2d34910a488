array set opt {threads 1 dont_use {} lefs {} macro_libs {} reset {} aim 1 effort medium margin 0.1 stages {} keep {}}
array set opt $argv
foreach key {top files sdc out libs} {
  if {![info exists opt($key)]} {
    error "synth.tcl: missing word '$key'"
  }
}
file mkdir $opt(out)

# LIBRARIES
# The standard cells come first because the first library sets the units.
foreach lib $opt(libs) {
  read_liberty $lib
}
foreach lib $opt(macro_libs) {
  read_liberty $lib
}
if {[llength $opt(dont_use)] > 0} {
  set_dont_use $opt(dont_use)
}
foreach lef $opt(lefs) {
  read_lef $lef
}

# SOURCES
set sources {}
set includes {}
set list_file [open $opt(files)]
foreach line [split [read $list_file] "\n"] {
  set word [string trim $line]
  if {$word eq "" || [string match "//*" $word] || [string match "#*" $word]} {
    continue
  }
  if {[regexp {^\+incdir\+(.+)$} $word -> dir]} {
    lappend includes $dir
  } else {
    lappend sources $word
  }
}
close $list_file
foreach dir $includes {
  read_rtl -include $dir
}

# Kept modules keep the ports of their text and no logic crosses their borders, so each can be
# proved alone against its RTL, and layout carries them to the routed netlist. Each is built where
# it stands, with the times of the whole design. Built once for all places, as with -ports, they
# left the buffers of their port nets to layout, and the netlist's own timing missed by a
# nanosecond.
set apart_option {}
if {[llength $opt(keep)] > 0} {
  set_keep_hierarchy -in_place {*}$opt(keep)
  set apart_option -modules_apart
}
read_rtl -top $opt(top) -ignore_assertions {*}$apart_option {*}$sources

# SETTINGS
set_thread_count $opt(threads)
if {$opt(reset) ne ""} {
  set_reset_inputs $opt(reset)
}
set_design_rules -same_polarity -no_loops
read_sdc $opt(sdc)

# Synthesis builds for a share of the period and reports against the whole of it
set_layout_estimate -figures [list aim $opt(aim)]
set stage_option {}
if {$opt(stages) ne ""} {
  set stage_option [list -stages $opt(stages)]
}
synthesize -effort $opt(effort) {*}$stage_option

# REPORTS
set dir $opt(out)
report_results > $dir/results.txt
report_worst_slack -max > $dir/wns.txt
report_tns -max > $dir/tns.txt
report_design_area > $dir/area.txt
report_cell_usage > $dir/cells.txt
report_memories > $dir/memories.txt
report_checks -path_count 40 > $dir/paths.txt
set period [get_property [lindex [all_clocks] 0] period]
set critical [expr {$opt(margin) * $period}]
report_checks -path_count 1000000 -slack_max $critical -format end > $dir/critical_endpoints.txt
report_estimate -path_count 4 > $dir/estimate.txt
report_check_types -max_slew -max_capacitance -max_fanout -violators > $dir/design_rules.txt
report_self_check > $dir/self_check.txt
write_netlist $dir/$opt(top).v

# SUMMARY BY UNIT
# Endpoints within the margin (a share of the period) are grouped by the
# instances that start and end them. The worst path of each group is reported
# in full with its logic depth.
proc unit_of {name} {
  if {[string first "/" $name] < 0} {
    return port
  }
  set parts [split [lindex [split $name "/"] 0] "."]
  if {[lindex $parts 0] ne "u_core" || [llength $parts] < 3} {
    return top
  }
  if {[string match "g_port*" [lindex $parts 1]]} {
    return [lindex $parts 2]
  }
  return [lindex $parts 1]
}

proc endpoint {name} {
  if {[string first "/" $name] < 0} {
    return [get_ports $name]
  }
  return [get_pins $name]
}

# Register families drop the bit indexes and the cell tag of a register name
proc family_of {name} {
  regsub {\$.*$} [lindex [split $name "/"] 0] "" name
  regsub -all {\[[0-9]+\]} $name {[]} name
  return $name
}

set groups [dict create]
set families [dict create]
set failing 0
set near 0
set report [open $dir/critical_endpoints.txt]
foreach line [split [read $report] "\n"] {
  if {![regexp {^Endpoint (\S+), slack (\S+), from (\S+)} $line -> end slack start]} {
    continue
  }
  incr near
  set fails [expr {$slack < 0}]
  incr failing $fails
  set key "[unit_of $start] -> [unit_of $end]"
  if {![dict exists $groups $key]} {
    dict set groups $key [list 0 0 $slack $start $end]
  }
  lassign [dict get $groups $key] count count_failing worst first last
  dict set groups $key [list [incr count] [incr count_failing $fails] $worst $first $last]
  set family [family_of $end]
  if {![dict exists $families $family]} {
    dict set families $family [list 0 0 $slack [family_of $start]]
  }
  lassign [dict get $families $family] count count_failing worst first
  dict set families $family [list [incr count] [incr count_failing $fails] $worst $first]
}
close $report

set results [open $dir/results.txt]
set text [read $results]
close $results
foreach key {cells registers area} {
  if {![regexp -line "^$key (\\S+)\$" $text -> figure($key)]} {
    error "synth.tcl: no '$key' in results.txt"
  }
}
set macros [llength [get_cells -filter "is_macro == true" *]]
if {[llength $opt(macro_libs)] > 0 && $macros == 0} {
  error "synth.tcl: macro libraries were given but the netlist holds no macro"
}

set summary [open $dir/summary.txt w]
puts $summary "cells: $figure(cells)"
puts $summary "registers: $figure(registers)"
puts $summary "macros: $macros"
puts $summary "area (um2): $figure(area)"
puts $summary "worst setup slack (ps): [format %.1f [worst_slack -max]]"
puts $summary "total negative slack (ps): [format %.1f [total_negative_slack -max]]"
puts $summary "failing endpoints: $failing"
puts $summary "endpoints within the margin (ps): [format %.1f $critical]"
puts $summary "endpoints within the margin: $near"
puts $summary ""
puts $summary [format "%-28s %7s %9s %12s  %s" "start -> end unit" failing "in margin" "worst (ps)" "worst endpoint"]
foreach key [dict keys $groups] {
  lassign [dict get $groups $key] count count_failing slack start end
  puts $summary [format "%-28s %7d %9d %12.1f  %s" $key $count_failing $count $slack $end]
}
puts $summary ""
puts $summary [format "%7s %9s %12s  %s" failing "in margin" "worst (ps)" "register <- start of its worst path"]
foreach family [dict keys $families] {
  lassign [dict get $families $family] count count_failing slack start
  puts $summary [format "%7d %9d %12.1f  %s <- %s" $count_failing $count $slack $family $start]
}
close $summary

# Logic depth counts the cells after the launching register or macro, and
# buffers and inverters are counted apart because layout sizes them anew.
proc path_depth {file from_port} {
  set depth 0
  set buffers 0
  set cells {}
  set report [open $file]
  foreach line [split [read $report] "\n"] {
    if {![regexp {\-> \S+ \((\S+)\)} $line -> cell]} {
      continue
    }
    lappend cells $cell
  }
  close $report
  if {$from_port} {
    set cells [linsert $cells 0 "input port"]
  }
  foreach cell [lrange $cells 1 end] {
    incr depth
    if {[regexp {^(BUF|INV|HB)} $cell]} {
      incr buffers
    }
  }
  return [list $depth $buffers [lindex $cells 0]]
}

set summary [open $dir/summary.txt a]
puts $summary ""
puts $summary "worst path of each group"
foreach key [dict keys $groups] {
  lassign [dict get $groups $key] count count_failing slack start end
  set name [string map {" -> " "_to_"} $key]
  report_checks -to [endpoint $end] > $dir/path_$name.txt
  lassign [path_depth $dir/path_$name.txt [expr {[unit_of $start] eq "port"}]] depth buffers launch
  puts $summary "$key: slack $slack ps, $depth cells ($buffers buffers or inverters)"
  puts $summary "  from $start ($launch)"
  puts $summary "  to   $end"
}
close $summary
