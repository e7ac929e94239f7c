# op and valid come through the window from v0, and the ready goes into the window's path
# to the memory op's valid
set_input_delay -max $port_tight -clock clk [get_ports {i_op i_op_valid}]
set_output_delay -max $port_tight -clock clk [get_ports o_op_ready]

# PMP mirror from the scalar core
set_input_delay -max $port_chip -clock clk [get_ports {i_pmp_cfg i_pmp_addr i_priv}]
set_input_delay -min $port_chip_min -clock clk [get_ports {i_pmp_cfg i_pmp_addr i_priv}]
