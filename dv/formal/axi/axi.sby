[tasks]
bmc
timeout

[options]
mode bmc
bmc: depth 20
timeout: depth 16

[engines]
abc bmc3

[script]
bmc: read_slang -DFORMAL aly_pkg.sv aly_axi.sv fv_axi.sv --top fv_axi
bmc: chformal -remove c:*write_timeout_late_a c:*write_timeout_due_a c:*wlast_owed_a c:*wlast_waiting_a
timeout: read_slang -DFORMAL aly_pkg.sv aly_axi.sv fv_axi.sv --top fv_axi -G READS=0
timeout: chformal -assert -remove t:$check c:*write_timeout_late_a c:*write_timeout_due_a c:*wlast_owed_a c:*wlast_waiting_a %u %u %u %d
prep -top fv_axi

[files]
../../../rtl/pkg/aly_pkg.sv
../../../rtl/mem/aly_axi.sv
fv_axi.sv
