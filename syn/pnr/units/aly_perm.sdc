# flush reaches the write, ready and done through this unit
set_input_delay -max $port_through -clock clk [get_ports i_flush]
set_output_delay -max $port_through -clock clk [get_ports {o_wr o_ready o_done}]

# op, valid and write grant come through the window
set_input_delay -max $port_tight -clock clk [get_ports {i_op i_valid i_wr_gnt}]
