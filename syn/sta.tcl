foreach lib $::env(LIBS) {
  read_liberty $lib
}
read_verilog $::env(NETLIST)
link_design $::env(TOP)

set tq_prelayout 1
read_sdc $::env(SDC)

set report $::env(REPORT)
file delete $report

proc section {title} {
  global report
  set channel [open $report a]
  puts $channel "\n==== $title ====\n"
  close $channel
}

# SUMMARY
section "Cell count"
set channel [open $report a]
puts $channel "cells [llength [get_cells *]]"
close $channel

section "Setup WNS and TNS"
report_wns -digits 1 >> $report
report_tns -digits 1 >> $report
report_worst_slack -max -digits 1 >> $report

section "Hold worst slack"
report_worst_slack -min -digits 1 >> $report

# WORST PATHS
section "Worst 10 setup paths"
report_checks -path_delay max -group_path_count 10 -endpoint_path_count 1 \
  -fields {fanout capacitance slew net} -digits 1 >> $report

# DECISION TO PERMIT LOOP
# The issue bus lanes are kept as nets in synthesis, so the loop from the gate decision through
# the bus into the activate tracker state can be selected by name.
set issue_nets [get_nets -quiet {issue_if.lane* u_decide.issue_if.lane*}]
set registers {}
foreach cell [all_registers -cells] {
  dict set registers [get_full_name $cell] 1
}
set faw_flops {}
foreach pin [get_pins -quiet -of_objects [get_nets -quiet {u_decide.u_faw_track.*}] -filter "direction == output"] {
  set cell [get_cells -of_objects $pin]
  if {[dict exists $registers [get_full_name $cell]]} {
    lappend faw_flops $cell
  }
}
if {[llength $issue_nets] == 0 || [llength $faw_flops] == 0} {
  puts "ERROR: no issue bus nets or no tq_faw_track flops found in the netlist"
  exit 1
}
set loop_paths [find_timing_paths -through $issue_nets -to $faw_flops -path_delay max]
if {[llength $loop_paths] == 0} {
  puts "ERROR: no timed path from the issue bus into tq_faw_track"
  exit 1
}
section "Decision to permit loop (gate decision into tq_faw_track state)"
report_checks -through $issue_nets -to $faw_flops -path_delay max -fields {fanout capacitance slew net} \
  -digits 1 >> $report

# The energy credit registers the lane weights right after the issue bus.
set credit_flops {}
foreach pin [get_pins -quiet -of_objects [get_nets -quiet {u_decide.u_energy_credit.*}] -filter "direction == output"] {
  set cell [get_cells -of_objects $pin]
  if {[dict exists $registers [get_full_name $cell]]} {
    lappend credit_flops $cell
  }
}
if {[llength $credit_flops] == 0 || [llength [find_timing_paths -through $issue_nets -to $credit_flops -path_delay max]] == 0} {
  puts "ERROR: no timed path from the issue bus into tq_energy_credit"
  exit 1
}
section "Decision into the energy credit"
report_checks -through $issue_nets -to $credit_flops -path_delay max -fields {fanout capacitance slew net} \
  -digits 1 >> $report
