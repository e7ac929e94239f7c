# latency and ready come through from the op, which the window sends early; the valid
# comes through the window from the latency
set_input_delay -max $port_through -clock clk [get_ports {i_op i_peek_op}]
set_input_delay -max [expr {$clock_period * 0.85}] -clock clk [get_ports i_valid]

# write port 0 takes this result ahead of the register file's path to v0_next
set_output_delay -max $port_tight -clock clk [get_ports o_wr]
