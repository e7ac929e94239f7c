`verilator_config
// the package defines the geometry for every unit; not every build uses every constant
lint_off -rule UNUSEDPARAM -file "*aly_pkg.sv"
// the multiplier's latency is a function of the offered op's func and sew only; the window's op
// record also carries read-port fields that depend on that latency, which looks like a loop at
// the level of the whole record but is none bit by bit (the elaboration check finds no loop)
lint_off -rule UNOPTFLAT -file "*aly_window_issue.sv" -match "*pre_req*"
// an ordered write goes when the banks of the words before it take theirs, so the request's
// valid follows the other banks' ready; the ready depends on the address, the write enable and
// the held flag of the request only, which looks like a loop at the level of the whole request
// (the elaboration check finds no loop)
lint_off -rule UNOPTFLAT -file "*aly_bank_queue.sv" -match "*order_go*"
