// ============================================================================
// lint/verilator_pnr.vlt : Verilator waivers of the layout wrappers
// ============================================================================
`verilator_config

// Interfaces of one unit
// A wrapper holds a single unit, so the interface members that the other
// units drive or read stay undriven or unread there.
lint_off -rule UNUSEDSIGNAL -file "*rtl/if/*"
lint_off -rule UNDRIVEN -file "*rtl/if/*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/lane/hsm_*_if.sv"
lint_off -rule UNDRIVEN -file "*rtl/lane/hsm_*_if.sv"

// Package constants of absent units
lint_off -rule UNUSEDPARAM -file "*rtl/lane/hsm_lane_pkg.sv"
lint_off -rule UNUSEDPARAM -file "*rtl/lane/hsm_uncross_pkg.sv"
