[tasks]
bmc
cover

[options]
bmc: mode bmc
bmc: depth 9
cover: mode cover
cover: depth 9

[engines]
bmc: abc bmc3
cover: smtbmc yices

[script]
read_slang -DFORMAL -DALY_WINDOW_ENTRIES=4 aly_pkg.sv aly_window_pkg.sv aly_window_uq.sv aly_issue_seq.sv aly_window_elem.sv aly_window_skip.sv aly_scoreboard.sv aly_wresv.sv aly_rdport_alloc.sv aly_wp1_arb.sv aly_window_issue.sv aly_window_retire.sv aly_window.sv fv_window.sv --top fv_window
prep -top fv_window

[files]
../../../rtl/pkg/aly_pkg.sv
../../../rtl/core/aly_window_pkg.sv
../../../rtl/core/aly_window_uq.sv
../../../rtl/core/aly_issue_seq.sv
../../../rtl/core/aly_window_elem.sv
../../../rtl/core/aly_window_skip.sv
../../../rtl/core/aly_scoreboard.sv
../../../rtl/core/aly_wresv.sv
../../../rtl/core/aly_rdport_alloc.sv
../../../rtl/core/aly_wp1_arb.sv
../../../rtl/core/aly_window_issue.sv
../../../rtl/core/aly_window_retire.sv
../../../rtl/core/aly_window.sv
fv_window.sv
