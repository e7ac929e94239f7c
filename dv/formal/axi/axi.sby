[tasks]
bmc

[options]
mode bmc
depth 20

[engines]
abc bmc3

[script]
read_slang -DFORMAL aly_pkg.sv aly_axi.sv fv_axi.sv --top fv_axi
prep -top fv_axi

[files]
../../../rtl/pkg/aly_pkg.sv
../../../rtl/mem/aly_axi.sv
fv_axi.sv
