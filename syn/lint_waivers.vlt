`verilator_config
// Package helpers take whole coordinates and use a slice of them.
lint_off -rule UNUSEDSIGNAL -file "*rtl/pkg/rk_lattice_pkg.sv"
// Shared constants are used by some units only.
lint_off -rule UNUSEDPARAM -file "*rtl/pkg/*.sv"
// Black-box views have no body.
lint_off -file "*syn/macros_bb.sv"
// Configuration records are read field by field, so some fields of a copy stay unused.
lint_off -rule UNUSEDSIGNAL -file "*rtl/window/rk_window_intake.sv" -match "*'evt_active'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/window/rk_window_intake.sv" -match "*'evt_pending'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/host/rk_weight_config.sv" -match "*variable are not used: 'to'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/host/rk_weight_config.sv" -match "*variable are not used: 'from'*"
// Ring pointers carry a wrap bit that only the full and empty compares use.
lint_off -rule UNUSEDSIGNAL -file "*rtl/window/rk_window_intake.sv" -match "*'evt_dptr'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/window/rk_window_intake.sv" -match "*'evt_eptr'*"
// Only the low bits of the first round are needed to turn ring stamps into window rounds.
lint_off -rule UNUSEDSIGNAL -file "*rtl/window/rk_window_loader.sv" -match "*'ld_first_r'*"
// Only the marker and status of the last egress word are needed to spot a discard.
lint_off -rule UNUSEDSIGNAL -file "*rtl/frame/rk_pauli_frame.sv" -match "*'out_header'*"
