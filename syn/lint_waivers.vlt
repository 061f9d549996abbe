`verilator_config
// Package helpers take whole coordinates and use a slice of them.
lint_off -rule UNUSEDSIGNAL -file "*rtl/pkg/rk_lattice_pkg.sv"
// Shared constants are used by some units only.
lint_off -rule UNUSEDPARAM -file "*rtl/pkg/*.sv"
// Black-box views have no body.
lint_off -file "*syn/macros_bb.sv"
