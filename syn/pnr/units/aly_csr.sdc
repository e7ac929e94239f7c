# register port and interrupt
set_input_delay -max $port_chip -clock clk [get_ports {i_apb_* i_result_fire i_sub_error}]
set_input_delay -min $port_chip_min -clock clk [get_ports {i_apb_* i_result_fire i_sub_error}]
set_output_delay -max $port_chip -clock clk [get_ports {o_apb_* o_irq}]
set_output_delay -min $port_chip_min -clock clk [get_ports {o_apb_* o_irq}]

# the result handshake and the subordinate errors pass the top-level gates first
set_input_delay -max [expr {$clock_period * 0.70}] -clock clk [get_ports {i_result_fire i_sub_error}]

# controls feed paths through the AXI manager, and its events come through it from the chip
# port, so the counters take them with a tenth of the cycle
set_output_delay -max $port_tight -clock clk [get_ports o_ctrl]
set_input_delay -max [expr {$clock_period * 0.90}] -clock clk [get_ports i_mem_event]
