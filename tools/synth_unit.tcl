# synthesis and timing of one unit of aly_vpu at the slow corner, ports at the clock edge
# arguments: repository, ASAP7 Liberty folder, threads, unit
lassign $argv repo libdir threads unit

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
read_rtl -top $unit -ignore_assertions -blackbox fakeram7_2048x39 $files
set_design_rules -same_polarity

create_clock -name clk -period 2600 [get_ports i_clk]
set_clock_uncertainty 50 [get_clocks clk]
set data_inputs [lsearch -inline -all -not -exact [all_inputs] [get_ports i_clk]]
set_input_delay 0 -clock clk $data_inputs
set_output_delay 0 -clock clk [all_outputs]
set_false_path -from [get_ports i_rst_n]

synthesize -effort 2
report_results
report_checks -path_count 5
report_checks -path_count 200 -format end
