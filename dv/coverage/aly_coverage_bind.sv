// a bind whose target module is not in the build is ignored
bind aly_vpu aly_coverage_hook u_coverage_hook ();
bind aly_vpu aly_vpu_cover u_vpu_cover (.*);
bind tb_alu_top aly_coverage_hook u_coverage_hook ();
bind tb_axi aly_coverage_hook u_coverage_hook ();
bind tb_bankq aly_coverage_hook u_coverage_hook ();
bind tb_csr aly_coverage_hook u_coverage_hook ();
bind tb_dispatch aly_coverage_hook u_coverage_hook ();
bind tb_fma_top aly_coverage_hook u_coverage_hook ();
bind tb_fpu_top aly_coverage_hook u_coverage_hook ();
bind tb_lsu aly_coverage_hook u_coverage_hook ();
bind tb_mul_top aly_coverage_hook u_coverage_hook ();
bind tb_perm_top aly_coverage_hook u_coverage_hook ();
bind tb_tcm aly_coverage_hook u_coverage_hook ();
bind tb_vrf aly_coverage_hook u_coverage_hook ();
bind tb_window aly_coverage_hook u_coverage_hook ();
