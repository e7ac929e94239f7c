# the op comes through the window from v0, and the valid after the multiplier's latency
set_input_delay -max $port_tight -clock clk [get_ports i_op]
set_input_delay -max [expr {$clock_period * 0.85}] -clock clk [get_ports i_valid]

# write port 0 takes this result ahead of the register file's path to v0_next
set_output_delay -max $port_tight -clock clk [get_ports o_wr]
