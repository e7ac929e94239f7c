# ports on paths through the window: their neighbours keep a quarter of the cycle
set_input_delay -max $port_through -clock clk [get_ports {i_store_chainable i_ldu_wr i_ldu_pair}]
set_input_delay -max $port_through -clock clk [get_ports {i_mem_ready i_mul_div_busy i_fpu_div_busy}]
set_input_delay -max [expr {$clock_period * 0.45}] -clock clk [get_ports {i_perm_wr i_perm_ready i_perm_done}]
set_output_delay -max $port_through -clock clk [get_ports {o_alu_op o_mul_op o_fpu_op o_perm_op o_mem_op}]
set_output_delay -max $port_through -clock clk [get_ports {o_alu_valid o_mul_valid o_fpu_valid o_perm_valid o_mem_valid}]
set_output_delay -max $port_through -clock clk [get_ports {o_wr1 o_wr0_ldu o_ldu_wr_gnt o_ldu_pair_gnt o_perm_wr_gnt o_store_chain}]

# the fixed pipes' registered writes, joined by the top-level OR
set_input_delay -max $port_through -clock clk [get_ports i_wr0_pipes]

# v0 and the instruction leave their registers in the register file and dispatch with 0.20 of
# the cycle, because v0 passes on to the ops and the instruction's decode and skip need 0.70
set_input_delay -max [expr {$clock_period * 0.30}] -clock clk [get_ports {i_v0 i_insn}]

# a read request reaches the register file with half the cycle gone, and its read mux takes 0.40
set_output_delay -max [expr {$clock_period * 0.50}] -clock clk [get_ports o_rd]

# flush feeds paths through dispatch and the memory pipeline
set_output_delay -max $port_tight -clock clk [get_ports o_flush]

# v0_next comes through the register file from the write ports
set_input_delay -max $port_tight -clock clk [get_ports i_v0_next]

# result message at the coprocessor port
set_output_delay -max $port_chip -clock clk [get_ports o_result_*]
set_output_delay -min $port_chip_min -clock clk [get_ports o_result_*]
set_input_delay -max $port_chip -clock clk [get_ports i_result_ready]
set_input_delay -min $port_chip_min -clock clk [get_ports i_result_ready]

# result valid, exception and store pending also pass the top-level gates on their way to
# the coprocessor port, so the window keeps 0.30 of the cycle and the gates 0.10
set_output_delay -max [expr {$clock_period * 0.70}] -clock clk [get_ports {o_result_valid o_result_exc o_store_pending}]
