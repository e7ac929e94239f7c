# one clock at 384 MHz for every unit placed and routed alone; ASAP7 works in picoseconds
set clock_period 2600
create_clock -name clk -period $clock_period [get_ports i_clk]
set_clock_uncertainty -setup 50 [get_clocks clk]
set_clock_uncertainty -hold 10 [get_clocks clk]

# the logic outside a unit takes 40 percent of the cycle on each side, so a path from an
# input to a register or from a register to an output keeps 60 percent, and a path that
# crosses the unit from port to port keeps 20. The earliest arrival is a neighbouring
# register's clock insertion delay plus its clock-to-output at the fast corner
set io_max [expr {$clock_period * 0.4}]
set io_min 80
set unit_inputs [lsearch -inline -all -not -exact [all_inputs] [get_ports i_clk]]
set_input_delay -max $io_max -clock clk $unit_inputs
set_input_delay -min $io_min -clock clk $unit_inputs
set_output_delay -max $io_max -clock clk [all_outputs]
set_output_delay -min $io_min -clock clk [all_outputs]

# the reset is timed here, because the layout builds its buffer tree. It comes from the
# SoC's reset synchronizer register, so it arrives early in the cycle
set_input_delay -max [expr {$clock_period * 0.1}] -clock clk [get_ports i_rst_n]

set_driving_cell -lib_cell BUFx4_ASAP7_75t_R -pin Y $unit_inputs
set_load 2.0 [all_outputs]
