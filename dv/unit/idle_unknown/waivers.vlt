`verilator_config

// The harness shell and the invariant checker are built with -Wall only here. Their ports are
// wider than the fields they carry, and the checker keeps fields it reads in other builds.
lint_off -rule UNUSEDSIGNAL -file "*dv/tb/rmr_tb_top.sv"
lint_off -rule UNUSEDSIGNAL -file "*dv/formal/invariants/rmr_invariants.sv"

// The reset drives the block's asynchronous resets and the disable clause of its assertions.
lint_off -rule SYNCASYNCNET -file "*" -match "Signal flopped as both synchronous and async: '*.rst_n'"
