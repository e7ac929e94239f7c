[tasks]
prove
order
bound
errors
seq
bmc
retire

[options]
prove: mode prove
prove: depth 3
order: mode prove
order: depth 2
bound: mode bmc
bound: depth 68
errors: mode bmc
errors: depth 40
seq: mode prove
bmc: mode bmc
bmc: depth 10
retire: mode bmc
retire: depth 8

[engines]
prove: smtbmc bitwuzla
order: smtbmc bitwuzla
bound: abc bmc3
errors: abc bmc3
seq: abc --keep-going pdr
bmc: abc bmc3
retire: abc bmc3

[script]
prove: read_slang -DFORMAL aly_pkg.sv aly_agu_pkg.sv aly_store_hold.sv aly_bank_queue.sv fv_bank.sv --top fv_bank -G BOUND=0 -G HELPERS=1
order: read_slang -DFORMAL aly_pkg.sv aly_agu_pkg.sv aly_store_hold.sv aly_bank_queue.sv fv_bank.sv --top fv_bank -G BOUND=0 -G HELPERS=1 -G ABORT=0 -G ERRORS=0
bound: read_slang -DFORMAL aly_pkg.sv aly_agu_pkg.sv aly_store_hold.sv aly_bank_queue.sv fv_bank.sv --top fv_bank -G ABORT=0 -G ERRORS=0
errors: read_slang -DFORMAL aly_pkg.sv aly_agu_pkg.sv aly_store_hold.sv aly_bank_queue.sv fv_bank.sv --top fv_bank -G BANKS=1 -G ABORT=0
seq: read_slang -DFORMAL aly_pkg.sv aly_agu_pkg.sv aly_store_hold.sv aly_bank_queue.sv fv_bank.sv --top fv_bank -G BOUND=0 -G HELPERS=1
bmc: read_slang -DFORMAL aly_pkg.sv aly_agu_pkg.sv aly_store_hold.sv aly_bank_queue.sv fv_bank.sv --top fv_bank -G BOUND=0 -G HELPERS=1
retire: read_slang -DFORMAL aly_pkg.sv aly_agu_pkg.sv aly_store_hold.sv aly_bank_queue.sv fv_bank.sv --top fv_bank -G BOUND=0 -G RETIRE=1
prove: chformal -assert2assume c:*sequence_window_a
prove: chformal -assert -remove c:*seq_window_a c:*write_window_a c:*abort_drop_lost_a c:*resolved_monotonic_a c:*held_in_order_a c:*cut_side_a c:*abort_cut_a c:*ordered_run_a c:*ordered_in_order_a c:*ordered_distinct_a
order: chformal -remove c:*sequence_order_h c:*sequence_window_a
order: chformal -assert -remove c:*seq_window_a c:*write_window_a c:*abort_drop_lost_a c:*drop_when_idle_a c:*lost_in_abort_a c:*abort_cut_once_a c:*resolved_monotonic_a c:*held_in_order_a c:*cut_side_a c:*abort_cut_a
bound: chformal -assert -remove t:$check c:*grant_bound_a c:*answer_bound_a %u %d
errors: chformal -assert -remove t:$check c:*grant_bound_a c:*answer_bound_a %u %d
seq: chformal -remove c:*sequence_order_h c:*sequence_window_a
seq: chformal -assert2assume c:*_h
seq: chformal -assert -remove t:$check c:*seq_window_a c:*write_window_a c:*abort_drop_lost_a c:*drop_when_idle_a c:*lost_in_abort_a c:*abort_cut_once_a c:*resolved_monotonic_a c:*held_in_order_a c:*cut_side_a c:*abort_cut_a c:*ordered_run_a c:*ordered_in_order_a c:*ordered_distinct_a %u %u %u %u %u %u %u %u %u %u %u %u %d
bmc: chformal -remove c:*sequence_order_h
bmc: chformal -assert2assume c:*_h
bmc: chformal -assert -remove t:$check c:*sequence_window_a c:*seq_window_a c:*write_window_a c:*abort_drop_lost_a c:*drop_when_idle_a c:*lost_in_abort_a c:*abort_cut_once_a c:*resolved_monotonic_a c:*held_in_order_a c:*cut_side_a c:*abort_cut_a c:*ordered_run_a %u %u %u %u %u %u %u %u %u %u %u %d
retire: chformal -assert -remove t:$check c:*entry_retires_a %d
prep -top fv_bank

[files]
../../../rtl/pkg/aly_pkg.sv
../../../rtl/mem/aly_agu_pkg.sv
../../../rtl/mem/aly_store_hold.sv
../../../rtl/mem/aly_bank_queue.sv
fv_bank.sv
fv_bank_inv.svh
