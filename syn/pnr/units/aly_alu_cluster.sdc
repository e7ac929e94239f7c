# op and valid come through the window
set_input_delay -max $port_tight -clock clk [get_ports {i_op i_valid}]

# the result is registered and keeps a quarter of the cycle for the top-level OR of write port 0
set_output_delay -max $port_tight -clock clk [get_ports o_wr]
