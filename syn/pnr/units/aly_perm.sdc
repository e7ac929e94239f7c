# the write, ready and done are registered and go into the window's paths through it
set_output_delay -max $port_tight -clock clk [get_ports {o_wr o_ready o_done}]

# op, valid and write grant come through the window, flush from its register
set_input_delay -max $port_tight -clock clk [get_ports {i_op i_valid i_wr_gnt}]
set_input_delay -max $port_through -clock clk [get_ports i_flush]
