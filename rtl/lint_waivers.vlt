`verilator_config

// The package holds constants, types and functions for every unit, and each unit uses some
// of them, so unused package items and unused struct fields in its functions are expected.
lint_off -rule UNUSEDPARAM -file "*/agd_pkg.sv"
lint_off -rule UNUSEDSIGNAL -file "*/agd_pkg.sv"

// Every module uses rst_n in the disable condition of its assertions, which Verilator counts
// as a synchronous use of the asynchronous reset. No logic samples rst_n synchronously.
lint_off -rule SYNCASYNCNET
