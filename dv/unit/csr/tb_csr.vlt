`verilator_config
// the carry test forces and releases counters that the design writes every cycle
lint_off -rule MULTIDRIVEN -file "*aly_csr.sv" -match "*written by other process*"
