[tasks]
bmc

[options]
mode bmc
depth 9

[engines]
abc bmc3

[script]
read_slang -DFORMAL aly_pkg.sv aly_agu_pkg.sv aly_store_hold.sv aly_bank_queue.sv fv_bank.sv --top fv_bank
prep -top fv_bank

[files]
../../../rtl/pkg/aly_pkg.sv
../../../rtl/mem/aly_agu_pkg.sv
../../../rtl/mem/aly_store_hold.sv
../../../rtl/mem/aly_bank_queue.sv
fv_bank.sv
