# the write, ready and done leave the result queue through its read mux, so the unit keeps
# 0.35 of the cycle and the window's paths through it from them 0.55
set_output_delay -max [expr {$clock_period * 0.65}] -clock clk [get_ports {o_wr o_ready o_done}]

# op, valid and write grant come through the window, flush from its register
set_input_delay -max $port_tight -clock clk [get_ports {i_op i_valid i_wr_gnt}]
set_input_delay -max $port_through -clock clk [get_ports i_flush]
