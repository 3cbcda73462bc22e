`verilator_config

// The package holds the whole register map and every format width, and each
// build uses only part of it.
lint_off -rule UNUSEDPARAM -file "*rjec_pkg.sv"

// The assertion macros disable on the asynchronous reset, which Verilator
// takes for a synchronous use of it.
lint_off -rule SYNCASYNCNET
