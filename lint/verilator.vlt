`verilator_config

// Concurrent assertions sample the reset in "disable iff", which Verilator counts
// as a synchronous use of an asynchronous reset.
lint_off -rule SYNCASYNCNET -file "*" -match "*rst_n'*"

// The shared package holds the parameters of every unit and of the testbenches,
// so the RTL alone does not use every one.
lint_off -rule UNUSEDPARAM -file "*tev_pkg.sv"

// The descriptor unpack helpers take a whole 64-bit row and use its low bits.
lint_off -rule UNUSEDSIGNAL -file "*tev_pkg.sv" -match "*function variable*"

// The synchronizer output is the block's reset, so the same waiver applies to the
// flop that drives it.
lint_off -rule SYNCASYNCNET -file "*tev_reset_sync.sv" -match "*stages*"

// An output connected explicitly to nothing, as in .released (), is one the
// instance does not need. Ports left out of the connection list still warn.
lint_off -rule PINCONNECTEMPTY -file "*" -match "*released*"
