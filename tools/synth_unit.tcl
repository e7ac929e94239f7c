# synthesis and timing of one unit at the slow corner, register to register
# arguments: repository, ASAP7 Liberty folder, threads, top module, file list, port delay in ps
lassign $argv repo libdir threads top list port_delay
if {$port_delay eq ""} { set port_delay 1300 }

set libs [concat \
  [glob $libdir/asap7sc7p5t_AO_RVT_SS_nldm_*.lib.gz] \
  [glob $libdir/asap7sc7p5t_INVBUF_RVT_SS_nldm_*.lib.gz] \
  [glob $libdir/asap7sc7p5t_OA_RVT_SS_nldm_*.lib.gz] \
  [glob $libdir/asap7sc7p5t_SIMPLE_RVT_SS_nldm_*.lib.gz] \
  [glob $libdir/asap7sc7p5t_SEQ_RVT_SS_nldm_*.lib]]
read_liberty $libs
set_thread_count $threads

set files {}
foreach line [split $list ","] {
  if {$line ne ""} { lappend files $repo/$line }
}
read_rtl -top $top -ignore_assertions $files
set_design_rules -same_polarity

# ports of a unit meet other units' logic, so by default they keep half of the cycle each way
# (a port delay of 0 times the unit's own register-to-register paths)
create_clock -name clk -period 2600 [get_ports i_clk]
set_clock_uncertainty 50 [get_clocks clk]
set data_inputs [lsearch -inline -all -not -exact [all_inputs] [get_ports i_clk]]
set_input_delay -max $port_delay -clock clk $data_inputs
set_output_delay -max $port_delay -clock clk [all_outputs]
set_false_path -from [get_ports i_rst_n]

synthesize -effort 1
report_checks -path_count 5
