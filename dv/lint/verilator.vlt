`verilator_config

// The width helpers of rmr_pkg take the whole configuration struct and read
// one or two of its fields.
lint_off -rule UNUSEDSIGNAL -file "*rtl/rmr_pkg.sv" -match "Bits of function variable are not used: 'cfg'*"

// The disable iff of every concurrent assertion reads rst_ni, which Verilator
// counts as a synchronous use of the asynchronous reset.
lint_off -rule SYNCASYNCNET -file "*" -match "Signal flopped as both synchronous and async: 'rst_ni'"
