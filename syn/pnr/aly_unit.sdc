# one clock at 384 MHz for every unit placed and routed alone; ASAP7 works in picoseconds
set clock_period 2600
create_clock -name clk -period $clock_period [get_ports i_clk]
set_clock_uncertainty -setup 50 [get_clocks clk]
set_clock_uncertainty -hold 10 [get_clocks clk]

# port budgets, as arrival at an input and time left after an output
set port_default [expr {$clock_period * 0.55}]
set port_through [expr {$clock_period * 0.35}]
set port_tight [expr {$clock_period * 0.75}]
set port_chip [expr {$clock_period * 0.65}]
set port_min 80
set port_chip_min 20

set unit_inputs [lsearch -inline -all -not -exact [all_inputs] [get_ports i_clk]]
set_input_delay -max $port_default -clock clk $unit_inputs
set_input_delay -min $port_min -clock clk $unit_inputs
set_output_delay -max $port_default -clock clk [all_outputs]
set_output_delay -min $port_min -clock clk [all_outputs]

# reset from the SoC's reset register, through the top-level buffer tree to the unit pin
set reset_arrival [expr {$clock_period * 0.10}]
set reset_tree [expr {$clock_period * 0.10}]
set_input_delay -max [expr {$reset_arrival + $reset_tree}] -clock clk [get_ports i_rst_n]

set_driving_cell -lib_cell BUFx4_ASAP7_75t_R -pin Y $unit_inputs
set_load 2.0 [all_outputs]
