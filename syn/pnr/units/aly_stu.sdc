# the chain flag comes through the window
set_input_delay -max $port_tight -clock clk [get_ports i_store_chain]

# AXI write channels: the readies and the refusal come through the AXI manager from the chip port, and the
# response ready goes into its paths to the channel readies
set_input_delay -max [expr {$clock_period * 0.90}] -clock clk [get_ports {i_aw_ready i_w_ready i_aw_refused}]
set_output_delay -max $port_tight -clock clk [get_ports o_b_ready]

# flush reaches the store seal and pushes through this unit
set_input_delay -max $port_through -clock clk [get_ports i_flush]
