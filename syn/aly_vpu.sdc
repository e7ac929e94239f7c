# one clock at 384 MHz; ASAP7 libraries work in picoseconds
set clock_period 2600
create_clock -name clk -period $clock_period [get_ports i_clk]
set_clock_uncertainty 50 [get_clocks clk]

# ports: the scalar core, the interconnect and the APB bridge each leave
# 40 percent of the cycle to the VPU
set io_max [expr {$clock_period * 0.6}]
set io_min 20
set data_inputs [lsearch -inline -all -not -exact [all_inputs] [get_ports i_clk]]
set_input_delay -max $io_max -clock clk $data_inputs
set_input_delay -min $io_min -clock clk $data_inputs
set_output_delay -max $io_max -clock clk [all_outputs]
set_output_delay -min $io_min -clock clk [all_outputs]

# the reset comes from the SoC's reset register early in the cycle. It reaches each unit's pin
# through the top-level buffer tree within another tenth of the cycle, and every register of
# the unit through the unit's own tree (syn/pnr/aly_unit.sdc), so all units leave reset in one cycle
set_input_delay -max [expr {$clock_period * 0.1}] -clock clk [get_ports i_rst_n]
