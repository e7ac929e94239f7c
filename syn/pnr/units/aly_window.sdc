# ports on paths through the window: their neighbours keep a quarter of the cycle
set_input_delay -max $port_through -clock clk [get_ports {i_v0 i_store_chainable i_ldu_wr i_ldu_pair i_mem_ready}]
set_output_delay -max $port_through -clock clk [get_ports {o_alu_op o_perm_valid o_perm_op o_mem_valid o_mem_op}]
set_output_delay -max $port_through -clock clk [get_ports {o_wr1 o_wr0_ldu o_ldu_wr_gnt o_ldu_pair_gnt o_perm_wr_gnt o_store_chain}]

# flush feeds paths through dispatch, the permutation unit and the memory pipeline
set_output_delay -max $port_tight -clock clk [get_ports o_flush]

# the latency and ready of the multiplier and FPU come through them from o_mul_op and o_fpu_op,
# which leave the window a quarter of the cycle; the valid that follows goes straight to a register
set_output_delay -max $port_tight -clock clk [get_ports {o_mul_op o_fpu_op}]
set_output_delay -max [expr {$clock_period * 0.25}] -clock clk [get_ports {o_alu_valid o_mul_valid o_fpu_valid}]

# paths through the permutation unit and the register file end here
set_input_delay -max $port_tight -clock clk [get_ports {i_perm_wr i_perm_ready i_perm_done i_v0_next}]

# result message at the coprocessor port
set_output_delay -max $port_chip -clock clk [get_ports o_result_*]
set_output_delay -min $port_chip_min -clock clk [get_ports o_result_*]
set_input_delay -max $port_chip -clock clk [get_ports i_result_ready]
set_input_delay -min $port_chip_min -clock clk [get_ports i_result_ready]

# result valid, exception and store pending also pass the top-level gates on their way to
# the coprocessor port, so the window keeps 0.30 of the cycle and the gates 0.10
set_output_delay -max [expr {$clock_period * 0.70}] -clock clk [get_ports {o_result_valid o_result_exc o_store_pending}]

# the write ports come back from the top-level OR and from o_wr1
set_input_delay -max $port_tight -clock clk [get_ports i_wr]
