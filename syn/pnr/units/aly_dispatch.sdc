# coprocessor issue and commit
set_input_delay -max $port_chip -clock clk [get_ports {i_issue_* i_commit_*}]
set_input_delay -min $port_chip_min -clock clk [get_ports {i_issue_* i_commit_*}]
set_output_delay -max $port_chip -clock clk [get_ports o_issue_ready]
set_output_delay -min $port_chip_min -clock clk [get_ports o_issue_ready]

# flush reaches o_issue_ready through the instruction buffer. Dispatch sits beside the window,
# so this net takes half the wire's share and the path through keeps a twentieth of the cycle
set_input_delay -max [expr {$clock_period * 0.30}] -clock clk [get_ports i_flush]

# the store-drained flag at the coprocessor port is made from the buffer's store flag, and the
# issue valid passes the top-level trap gate, so dispatch keeps 0.30 of the cycle on them
set_output_delay -max [expr {$clock_period * 0.70}] -clock clk [get_ports o_ibuf_store]
set_input_delay -max [expr {$clock_period * 0.70}] -clock clk [get_ports i_issue_valid]

# the instruction leaves out_insn_r with 0.20 of the cycle for the window's decode and skip
set_output_delay -max [expr {$clock_period * 0.80}] -clock clk [get_ports o_insn]
