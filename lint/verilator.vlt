`verilator_config

// Each package holds its block's whole register map and every format width,
// and each build uses only part of it. The candidate package serves more than
// one block, and each uses only part of it.
lint_off -rule UNUSEDPARAM -file "*rjec_pkg.sv"
lint_off -rule UNUSEDPARAM -file "*rjec_cone_pkg.sv"
lint_off -rule UNUSEDPARAM -file "*rjec_puw_pkg.sv"
lint_off -rule UNUSEDPARAM -file "*rjec_cand_pkg.sv"
lint_off -rule UNUSEDPARAM -file "*rjec_tag_pkg.sv"
lint_off -rule UNUSEDPARAM -file "*rjec_menu_pkg.sv"

// The assertion macros disable on the asynchronous reset, which Verilator
// takes for a synchronous use of it.
lint_off -rule SYNCASYNCNET
