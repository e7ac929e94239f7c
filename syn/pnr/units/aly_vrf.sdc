# v0 feeds the window's paths to the units, v0_next comes through from the write ports
set_output_delay -max $port_tight -clock clk [get_ports o_v0]
set_output_delay -max $port_through -clock clk [get_ports o_v0_next]

# write port 1 and the load half of write port 0 come through the window's arbitration
set_input_delay -max $port_tight -clock clk [get_ports i_wr]
