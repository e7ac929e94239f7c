# whole-design synthesis and timing of aly_vpu at the slow corner
# arguments: repository, ASAP7 Liberty folder, threads
lassign $argv repo libdir threads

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

# the TCM keeps its own module, where the testbench's request monitor binds in the netlist too
set_keep_hierarchy -in_place aly_tcm
read_rtl -top aly_vpu -ignore_assertions -blackbox fakeram7_2048x39 $files
set_design_rules -same_polarity
read_sdc $repo/syn/aly_vpu.sdc
synthesize -effort 2
report_results
report_cell_usage
report_checks -path_count 10
report_checks -path_count 5000 -format end
write_netlist aly_vpu_synth.v
