source $::env(SCRIPTS_DIR)/load.tcl
load_design 6_final.odb 6_final.sdc

# The constraints are read again from syn/tq.sdc, so every partition is judged by the budgets as
# they are now, even one laid out before a budget changed.
read_sdc $::env(SDC_FILE)

# The flow reports the worst slack over both corners together, so each corner is timed here
# with the parasitics that the flow extracted from the routed design.
set spef $::env(RESULTS_DIR)/6_final.spef
if {![file exists $spef]} {
  error "$spef is missing"
}
read_spef $spef
set_propagated_clock [all_clocks]

set report $::env(REPORTS_DIR)/7_pnr_sta.rpt
file delete $report

proc section {title} {
  global report
  set channel [open $report a]
  puts $channel "\n==== $title ====\n"
  close $channel
}

proc line {text} {
  global report
  set channel [open $report a]
  puts $channel $text
  close $channel
}

# ROUTING
# A signal net with two or more pins and no wire is unrouted.
set block [ord::get_db_block]
set unrouted 0
foreach net [$block getNets] {
  if {[$net isSpecial] || [$net getSigType] in {POWER GROUND}} {
    continue
  }
  set pins [expr {[llength [$net getITerms]] + [llength [$net getBTerms]]}]
  if {$pins >= 2 && [$net getWire] eq "NULL"} {
    incr unrouted
  }
}
section "Routing"
line "unrouted nets $unrouted"

# CORNERS
foreach corner $::env(CORNERS) {
  section "Corner $corner"
  line "setup worst slack [format %.2f [worst_slack -corner $corner -max]]"
  line "hold worst slack [format %.2f [worst_slack -corner $corner -min]]"
  report_checks -corner $corner -path_delay max -digits 2 >> $report
  report_checks -corner $corner -path_delay min -digits 2 >> $report
}
