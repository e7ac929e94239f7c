# v0 feeds the window's paths to the units and leaves with 0.20 of the cycle, v0_next comes
# through from the write ports
set_output_delay -max [expr {$clock_period * 0.80}] -clock clk [get_ports o_v0]

# the window's read requests arrive with half the cycle gone
set_input_delay -max [expr {$clock_period * 0.60}] -clock clk [get_ports i_rd]
set_output_delay -max $port_through -clock clk [get_ports o_v0_next]

# write port 1 and the load half of write port 0 come through the window's arbitration
set_input_delay -max $port_tight -clock clk [get_ports i_wr]
