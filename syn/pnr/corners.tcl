# worst setup and hold slack of a routed unit at each corner with wires from the global
# routes, port constraints and unrouted nets, written to corners.rpt for report.py
source $::env(SCRIPTS_DIR)/load.tcl
load_design 6_final.odb 6_final.sdc
estimate_parasitics -global_routing

set report [open $::env(REPORTS_DIR)/corners.rpt w]
foreach corner {WC BC} {
  foreach {check delay} {setup max hold min} {
    puts $report [format "slack %s %s %.1f" $corner $check [worst_slack -corner $corner -$delay]]
  }
}

# every port but the clock needs a minimum and a maximum delay
if {[check_setup -verbose -no_input_delay -no_output_delay -unconstrained_endpoints]} {
  puts $report "port delays complete"
} else {
  puts $report "port delays incomplete"
}

# signal nets with two or more pins and no wire
set unrouted 0
foreach net [[ord::get_db_block] getNets] {
  if {[$net getSigType] in {POWER GROUND}} { continue }
  if {[llength [$net getITerms]] + [llength [$net getBTerms]] < 2} { continue }
  if {[$net getWire] eq "NULL"} { incr unrouted }
}
puts $report "unrouted nets $unrouted"
close $report
