[tasks]
bmc
prove

[options]
bmc: mode bmc
bmc: depth 9
prove: mode prove

[engines]
bmc: abc bmc3
prove: abc pdr

[script]
read_slang -DFORMAL aly_pkg.sv aly_agu_pkg.sv aly_bank_queue.sv fv_bank.sv --top fv_bank
prep -top fv_bank

[files]
../../../rtl/pkg/aly_pkg.sv
../../../rtl/mem/aly_agu_pkg.sv
../../../rtl/mem/aly_bank_queue.sv
fv_bank.sv
