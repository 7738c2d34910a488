# Figures by corner for the summary script, one "key: value" a line, written
# after the flow's own final report has extracted parasitics.

set report [open $::env(REPORTS_DIR)/ckb_final.rpt w]

# TIMING
set async_pins [all_registers -async_pins]
foreach corner {WC BC} {
  puts $report "setup_wns_$corner: [format %.2f [worst_slack -corner $corner -max]]"
  puts $report "setup_tns_$corner: [format %.2f [total_negative_slack -corner $corner -max]]"
  puts $report "hold_wns_$corner: [format %.2f [worst_slack -corner $corner -min]]"
  puts $report "hold_tns_$corner: [format %.2f [total_negative_slack -corner $corner -min]]"
  foreach {check delay} {recovery max removal min} {
    set paths [find_timing_paths -path_delay $delay -corner $corner -to $async_pins]
    if {[llength $paths] == 0} {
      puts $report "${check}_wns_$corner: untimed"
    } else {
      puts $report "${check}_wns_$corner: [format %.2f [get_property [lindex $paths 0] slack]]"
    }
  }
}

# CELLS
set cells 0
set area 0.0
set block [ord::get_db_block]
set dbu [$block getDbUnitsPerMicron]
foreach inst [$block getInsts] {
  set master [$inst getMaster]
  if {[regexp {^(FILLER|DECAP|TAPCELL)} [$master getName]]} {
    continue
  }
  incr cells
  set area [expr {$area + double([$master getWidth]) * [$master getHeight] / $dbu / $dbu}]
}
puts $report "cells: $cells"
puts $report "area_um2: [format %.1f $area]"
set core [$block getCoreArea]
puts $report "core_um2: [format %.1f [expr {double([$core dx]) * [$core dy] / $dbu / $dbu}]]"

# ROUTING
# A signal net with two or more connections and no wire is counted unrouted.
set unrouted 0
foreach net [$block getNets] {
  if {[$net isSpecial] || [$net getSigType] in {POWER GROUND}} {
    continue
  }
  if {[llength [$net getITerms]] + [llength [$net getBTerms]] < 2} {
    continue
  }
  if {[$net getWire] eq "NULL"} {
    incr unrouted
  }
}
puts $report "unrouted_nets: $unrouted"
close $report

report_checks -path_delay max -corner WC -group_path_count 10 -format full_clock_expanded \
  > $::env(REPORTS_DIR)/ckb_setup_WC.rpt
report_checks -path_delay min -corner BC -group_path_count 10 -format full_clock_expanded \
  > $::env(REPORTS_DIR)/ckb_hold_BC.rpt
report_checks -path_delay min -corner WC -group_path_count 10 -format full_clock_expanded \
  > $::env(REPORTS_DIR)/ckb_hold_WC.rpt
report_checks -path_delay max -corner BC -group_path_count 10 -format full_clock_expanded \
  > $::env(REPORTS_DIR)/ckb_setup_BC.rpt
