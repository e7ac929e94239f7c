# op and valid come through the window from v0, and the chainable flags go into its path to
# the chain flag
set_input_delay -max $port_tight -clock clk [get_ports {i_op_* i_op_valid}]
set_output_delay -max $port_tight -clock clk [get_ports o_store_chainable_*]

# flush reaches the AXI abort through the issue queue
set_input_delay -max $port_through -clock clk [get_ports i_flush]

# the store-busy flag reaches the store-drained flag at the coprocessor port
set_output_delay -max [expr {$clock_period * 0.70}] -clock clk [get_ports o_store_busy]

# the agu's ready comes at the window's figure
set_input_delay -max $port_through -clock clk [get_ports u_agu_o_op_ready]
