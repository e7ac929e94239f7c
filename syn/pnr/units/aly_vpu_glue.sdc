# the top level's own gates sit in the wire between units, so their ports take the shares of
# the units they meet and the wire's tenth of the cycle is theirs
set unit_share [expr {$clock_period * 0.45}]
set glue_inputs [lsearch -inline -all -not -exact $unit_inputs [get_ports i_rst_n]]
set_input_delay -max $unit_share -clock clk $glue_inputs
set_output_delay -max $unit_share -clock clk [all_outputs]

# write port 0 joins the fixed pipes' registered results, which the window also takes, and
# the window's load write
set_input_delay -max [expr {$clock_period * 0.25}] -clock clk [get_ports {u_alu_o_wr_* u_mul_o_wr_* u_fpu_o_wr_*}]
set_input_delay -max [expr {$clock_period * 0.65}] -clock clk [get_ports u_window_o_wr0_ldu_*]
set_output_delay -max [expr {$clock_period * 0.25}] -clock clk [get_ports u_vrf_i_wr_*]
set_output_delay -max [expr {$clock_period * 0.65}] -clock clk [get_ports u_window_i_wr0_pipes_*]

# ports of the chip and the unit ports behind them, which leave the pin wire to these gates
set chip_share [expr {$clock_period * 0.60}]
set_input_delay -max $chip_share -clock clk [get_ports {i_cp_* i_saxi_*}]
set_input_delay -min $port_chip_min -clock clk [get_ports {i_cp_* i_saxi_*}]
set_output_delay -max $chip_share -clock clk [get_ports o_cp_*]
set_output_delay -min $port_chip_min -clock clk [get_ports o_cp_*]
set behind_pins {u_window_o_result_* u_dispatch_o_issue_ready u_dispatch_o_ibuf_store u_window_o_store_pending
  u_lsu_o_store_busy u_tcm_o_saxi_*}
set_input_delay -max [expr {$clock_period * 0.30}] -clock clk [get_ports $behind_pins]
set_output_delay -max [expr {$clock_period * 0.30}] -clock clk [get_ports {u_dispatch_i_issue_valid u_csr_i_result_fire u_csr_i_sub_error}]

# flush reaches the issue ready through dispatch at 0.35 of the cycle, after the window's reset
# gate, so this gate keeps 0.05
set_input_delay -max [expr {$clock_period * 0.35}] -clock clk [get_ports u_dispatch_o_issue_ready]
# the subordinate port's responses leave the TCM at its chip-port figure
set_input_delay -max [expr {$clock_period * 0.35}] -clock clk [get_ports u_tcm_o_saxi_*]

# the reset gates of the chip ports sit at the pins, before the top-level reset tree
set_input_delay -max $reset_arrival -clock clk [get_ports i_rst_n]
