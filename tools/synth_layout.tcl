# synthesis of one unit for its layout, with the hints and the reference that the
# equivalence check of the routed netlist reads
# arguments: repository, ASAP7 Liberty folder, threads, unit, output folder, effort (2 or 3),
# the submodules kept as modules, so that the equivalence check can take them one by one,
# and the children kept as black boxes, whose own layouts cover them
lassign $argv repo libdir threads unit out effort keep boxes
if {$effort eq ""} { set effort 2 }

set libs [concat \
  [glob $libdir/asap7sc7p5t_AO_RVT_SS_nldm_*.lib.gz] \
  [glob $libdir/asap7sc7p5t_INVBUF_RVT_SS_nldm_*.lib.gz] \
  [glob $libdir/asap7sc7p5t_OA_RVT_SS_nldm_*.lib.gz] \
  [glob $libdir/asap7sc7p5t_SIMPLE_RVT_SS_nldm_*.lib.gz] \
  [glob $libdir/asap7sc7p5t_SEQ_RVT_SS_nldm_*.lib] \
  [glob $libdir/fakeram7_2048x39.lib]]
read_liberty $libs
set_thread_count $threads

set files {}
set list [open $repo/rtl/aly_vpu.f]
foreach line [split [read $list] "\n"] {
  if {$line ne ""} { lappend files $repo/$line }
}
close $list
set blackboxes [list -blackbox fakeram7_2048x39]
foreach box $boxes { lappend blackboxes -blackbox $box }
read_rtl -top $unit -ignore_assertions {*}$blackboxes $files
# each kept module is built in place, with the timing of the whole unit and the ports of its text
if {$keep ne ""} { set_keep_hierarchy -in_place $keep }
set_design_rules -same_polarity
set_tie_cells -high {TIEHIx1_ASAP7_75t_R H} -low {TIELOx1_ASAP7_75t_R L}
read_sdc $out/unit.sdc
write_reference -findings $out/ref.found $out/ref.v
synthesize -effort $effort -stages $out/stages
report_results
report_checks -path_count 5
write_netlist $out/net.v
