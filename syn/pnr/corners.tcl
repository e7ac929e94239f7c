# worst setup and hold slack of a routed unit at each corner, wires from the global routes
source $::env(SCRIPTS_DIR)/load.tcl
load_design 6_final.odb 6_final.sdc
estimate_parasitics -global_routing

foreach corner {WC BC} {
  foreach {check delay} {setup max hold min} {
    puts "corner $corner $check"
    report_checks -corner $corner -path_delay $delay -format slack_only -digits 1
  }
}

# signal nets with two or more pins and no wire
set unrouted 0
foreach net [[ord::get_db_block] getNets] {
  if {[$net getSigType] in {POWER GROUND}} { continue }
  if {[llength [$net getITerms]] + [llength [$net getBTerms]] < 2} { continue }
  if {[$net getWire] eq "NULL"} { incr unrouted }
}
puts "unrouted nets $unrouted"
