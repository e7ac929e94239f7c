# op and valid come through the window, and the divider's busy flag goes into its path to the valid
set_input_delay -max $port_tight -clock clk [get_ports {i_op i_valid}]
set_output_delay -max $port_tight -clock clk [get_ports o_div_busy]

# the result is registered and keeps a quarter of the cycle for the top-level OR of write port 0
set_output_delay -max $port_tight -clock clk [get_ports o_wr]

# flush from the window register
set_input_delay -max $port_through -clock clk [get_ports i_flush]
