# subordinate port
set_input_delay -max $port_chip -clock clk [get_ports i_saxi_*]
set_input_delay -min $port_chip_min -clock clk [get_ports i_saxi_*]
set_output_delay -max $port_chip -clock clk [get_ports o_saxi_*]
set_output_delay -min $port_chip_min -clock clk [get_ports o_saxi_*]

# a bank's ready comes through from the requests
set_input_delay -max $port_through -clock clk [get_ports i_req]
set_output_delay -max $port_through -clock clk [get_ports o_ready]
