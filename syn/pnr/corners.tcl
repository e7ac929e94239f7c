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

# worst setup paths at the slow corner and the paths from port to port, for the record
set paths [open $::env(REPORTS_DIR)/paths.rpt w]
close $paths
report_checks -corner WC -path_delay max -group_path_count 20 -format end >> $::env(REPORTS_DIR)/paths.rpt
report_checks -corner WC -path_delay max -fields {fanout} >> $::env(REPORTS_DIR)/paths.rpt
set port_inputs [lsearch -inline -all -not -exact [all_inputs] [get_ports i_clk]]
report_checks -corner WC -path_delay max -from $port_inputs -to [all_outputs] -group_path_count 20 \
  -format end >> $::env(REPORTS_DIR)/paths.rpt
