[tasks]
prove
bmc

[options]
prove: mode prove
prove: depth 3
bmc: mode bmc
bmc: depth 10

[engines]
prove: smtbmc bitwuzla
bmc: abc bmc3

[script]
prove: read_slang -DFORMAL aly_pkg.sv aly_agu_pkg.sv aly_store_hold.sv aly_bank_queue.sv fv_bank.sv --top fv_bank -G MERGE=1 -G BOUND=0 -G HELPERS=1
bmc: read_slang -DFORMAL aly_pkg.sv aly_agu_pkg.sv aly_store_hold.sv aly_bank_queue.sv fv_bank.sv --top fv_bank -G MERGE=1 -G BOUND=0 -G HELPERS=1
prove: chformal -assert2assume c:*sequence_window_a
prove: chformal -assert -remove c:*seq_window_a c:*write_window_a c:*abort_drop_lost_a c:*resolved_monotonic_a c:*held_in_order_a c:*cut_side_a c:*abort_cut_a c:*ordered_run_a
bmc: chformal -remove c:*sequence_order_h
bmc: chformal -assert2assume c:*_h
bmc: chformal -assert -remove t:$check c:*sequence_window_a c:*seq_window_a c:*write_window_a c:*abort_drop_lost_a c:*drop_when_idle_a c:*lost_in_abort_a c:*abort_cut_once_a c:*resolved_monotonic_a c:*held_in_order_a c:*cut_side_a c:*abort_cut_a c:*ordered_run_a %u %u %u %u %u %u %u %u %u %u %u %d
prep -top fv_bank

[files]
../../../rtl/pkg/aly_pkg.sv
../../../rtl/mem/aly_agu_pkg.sv
../../../rtl/mem/aly_store_hold.sv
../../../rtl/mem/aly_bank_queue.sv
../bank/fv_bank.sv
../bank/fv_bank_inv.svh
