# manager port
set_input_delay -max $port_chip -clock clk [get_ports i_maxi_*]
set_input_delay -min $port_chip_min -clock clk [get_ports i_maxi_*]
set_output_delay -max $port_chip -clock clk [get_ports o_maxi_*]
set_output_delay -min $port_chip_min -clock clk [get_ports o_maxi_*]

# the channel readies and refusals come through from the manager port, so the load and store units take
# them straight into a register
set_output_delay -max [expr {$clock_period * 0.20}] -clock clk [get_ports {o_ar_ready o_aw_ready o_w_ready o_ar_refused o_aw_refused}]

# controls and the response readies pass through to them as well
set_input_delay -max $port_through -clock clk [get_ports {i_ctrl i_b_ready i_r_ready}]

# the error and timeout events come through from the manager port too, and go straight into
# the register block's counters
set_output_delay -max [expr {$clock_period * 0.20}] -clock clk [get_ports o_evt_*]
