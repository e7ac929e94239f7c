# the TCM's request and ready pass through the TCM
set_output_delay -max $port_tight -clock clk [get_ports o_tcm_req]
set_input_delay -max $port_tight -clock clk [get_ports i_tcm_ready]

# AXI read channel: the address ready and refusal come through the AXI manager from the chip port, and
# the data ready goes into its paths to the channel readies
set_input_delay -max [expr {$clock_period * 0.90}] -clock clk [get_ports {i_ar_ready i_ar_refused}]
set_output_delay -max $port_tight -clock clk [get_ports o_r_ready]

# register file writes pass through the window's arbitration, and its grants come through it
set_output_delay -max $port_tight -clock clk [get_ports {o_wr o_wr_pair}]
set_input_delay -max $port_tight -clock clk [get_ports {i_wr_gnt i_wr_pair_gnt}]

# flush reaches the store answers through this unit
set_input_delay -max $port_through -clock clk [get_ports i_flush]
