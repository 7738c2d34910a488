foreach name {STA_LIBS STA_NETLIST STA_TOP STA_SDC STA_OUT} {
  if {![info exists ::env($name)] || $::env($name) eq ""} {
    puts "sta.tcl: $name is not set"
    exit 1
  }
}
set out $::env(STA_OUT)
file mkdir $out

# DESIGN
foreach lib $::env(STA_LIBS) {
  read_liberty $lib
}
read_verilog $::env(STA_NETLIST)
link_design $::env(STA_TOP)
read_sdc $::env(STA_SDC)

# REPORTS
# Clocks are ideal and wires carry no load, so hold here is the margin that
# the cells alone give. Layout repeats the check with the clock tree.
report_checks -path_delay max -group_path_count 20 -format full_clock_expanded \
  > $out/setup_paths.txt
report_checks -path_delay min -group_path_count 20 -format full_clock_expanded \
  > $out/hold_paths.txt
report_checks -path_delay max -group_path_count 100000 -slack_max 0 -format end \
  > $out/setup_violators.txt
report_checks -path_delay min -group_path_count 100000 -slack_max 0 -format end \
  > $out/hold_violators.txt

set summary [open $out/summary.txt w]
puts $summary "worst setup slack (ps): [format %.1f [worst_slack -max]]"
puts $summary "total negative setup slack (ps): [format %.1f [total_negative_slack -max]]"
puts $summary "setup violations: [sta::endpoint_violation_count max]"
puts $summary "worst hold slack (ps): [format %.1f [worst_slack -min]]"
puts $summary "total negative hold slack (ps): [format %.1f [total_negative_slack -min]]"
puts $summary "hold violations: [sta::endpoint_violation_count min]"
close $summary
