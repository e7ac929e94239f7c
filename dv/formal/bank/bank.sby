[tasks]
bmc
order
bound

[options]
bmc: mode bmc
bmc: depth 9
order: mode prove
bound: mode prove

[engines]
bmc: abc bmc3
order: abc --keep-going pdr
bound: abc --keep-going pdr

[script]
bmc: read_slang -DFORMAL aly_pkg.sv aly_agu_pkg.sv aly_store_hold.sv aly_bank_queue.sv fv_bank.sv --top fv_bank
bound: read_slang -DFORMAL aly_pkg.sv aly_agu_pkg.sv aly_store_hold.sv aly_bank_queue.sv fv_bank.sv --top fv_bank -G SLOT_PERIOD=2
order: read_slang -DFORMAL aly_pkg.sv aly_agu_pkg.sv aly_store_hold.sv aly_bank_queue.sv fv_bank.sv --top fv_bank -G BOUND=0 -G SLOT_PERIOD=2
prep -top fv_bank

[files]
../../../rtl/pkg/aly_pkg.sv
../../../rtl/mem/aly_agu_pkg.sv
../../../rtl/mem/aly_store_hold.sv
../../../rtl/mem/aly_bank_queue.sv
fv_bank.sv
