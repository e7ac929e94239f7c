rtl/pkg/aly_pkg.sv
rtl/core/aly_alu_pkg.sv
rtl/core/aly_perm_pkg.sv
rtl/core/aly_decode_pkg.sv
rtl/core/aly_fpu_pkg.sv
rtl/core/aly_window_pkg.sv
rtl/mem/aly_agu_pkg.sv
rtl/mem/aly_tcm_sub_pkg.sv
rtl/lib/aly_fifo.sv
rtl/lib/aly_ram_2048x72.sv
rtl/core/aly_alu.sv
rtl/core/aly_alu_adder.sv
rtl/core/aly_alu_cluster.sv
rtl/core/aly_alu_incr.sv
rtl/core/aly_alu_shifter.sv
rtl/core/aly_decode.sv
rtl/core/aly_decode_opf.sv
rtl/core/aly_decode_opi.sv
rtl/core/aly_decode_opm.sv
rtl/core/aly_decode_opv.sv
rtl/core/aly_dispatch.sv
rtl/core/aly_div.sv
rtl/core/aly_fpu.sv
rtl/core/aly_fpu_cluster.sv
rtl/core/aly_fpu_cvt.sv
rtl/core/aly_fpu_divsqrt.sv
rtl/core/aly_fpu_fma.sv
rtl/core/aly_fpu_misc.sv
rtl/core/aly_fpu_norm.sv
rtl/core/aly_fpu_red.sv
rtl/core/aly_fpu_rec7_table.sv
rtl/core/aly_ibuf.sv
rtl/core/aly_issue_seq.sv
rtl/core/aly_window_skip.sv
rtl/core/aly_mul.sv
rtl/core/aly_mul_cluster.sv
rtl/core/aly_mul_tree.sv
rtl/core/aly_perm_xbar.sv
rtl/core/aly_perm_compress.sv
rtl/core/aly_perm_combine.sv
rtl/core/aly_perm_red.sv
rtl/core/aly_perm_fsum.sv
rtl/core/aly_perm_mask.sv
rtl/core/aly_perm.sv
rtl/core/aly_rdport_alloc.sv
rtl/core/aly_scoreboard.sv
rtl/core/aly_vpu.sv
rtl/core/aly_vrf.sv
rtl/core/aly_vrf_lane.sv
rtl/core/aly_window.sv
rtl/core/aly_window_elem.sv
rtl/core/aly_window_issue.sv
rtl/core/aly_window_retire.sv
rtl/core/aly_window_uq.sv
rtl/core/aly_wp1_arb.sv
rtl/core/aly_wresv.sv
rtl/mem/aly_agu_seg.sv
rtl/mem/aly_agu_check.sv
rtl/mem/aly_agu_route.sv
rtl/mem/aly_agu_unit.sv
rtl/mem/aly_agu_elem.sv
rtl/mem/aly_agu_opq.sv
rtl/mem/aly_agu.sv
rtl/mem/aly_axi.sv
rtl/mem/aly_store_hold.sv
rtl/mem/aly_bank_queue.sv
rtl/mem/aly_csr.sv
rtl/mem/aly_ldu_axi.sv
rtl/mem/aly_ldu.sv
rtl/mem/aly_lsu_wdog.sv
rtl/mem/aly_lsu_iq.sv
rtl/mem/aly_lsu_fault.sv
rtl/mem/aly_lsu_report.sv
rtl/mem/aly_lsu.sv
rtl/mem/aly_pmp.sv
rtl/mem/aly_secded_dec.sv
rtl/mem/aly_secded_enc.sv
rtl/mem/aly_stu_axi.sv
rtl/mem/aly_stu.sv
rtl/mem/aly_tcm.sv
rtl/mem/aly_tcm_bank.sv
rtl/mem/aly_tcm_sub_rd.sv
rtl/mem/aly_tcm_sub_wr.sv
rtl/mem/aly_tcm_sub.sv
