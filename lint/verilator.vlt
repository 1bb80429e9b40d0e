// ============================================================================
// lint/verilator.vlt : Verilator lint waivers, each with its reason
// ============================================================================
`verilator_config

// Package constants
// The package also serves testbenches and the other build size, so a build
// need not read every constant (AXI response codes, build sizes, field offsets).
lint_off -rule UNUSEDPARAM -file "*rtl/pkg/hsm_pkg.sv"

// Message field decoders
// Each decoder takes the whole 256-bit message and returns one field.
lint_off -rule UNUSEDSIGNAL -file "*rtl/pkg/hsm_pkg.sv" -match "*function variable*'msg'*"

// AXI write response
// The journal issues one ID, and bresp bit 1 alone tells SLVERR or DECERR.
lint_off -rule UNUSEDSIGNAL -file "*rtl/if/hsm_axi_wr_if.sv" -match "*'bid'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/if/hsm_axi_wr_if.sv" -match "*'bresp'[0]*"

// Journal ring base
// The ring starts on a 4 KiB page, so the low 12 bits of the base are not read.
lint_off -rule UNUSEDSIGNAL -file "*rtl/if/hsm_cfg_if.sv" -match "*'jrn_base'[11:0]*"

// Sequencer port count
// The sequencer takes its port count as a parameter named after the package
// constant it defaults to, so that the proofs can build it with four ports.
lint_off -rule VARHIDDEN -file "*rtl/sequencer/hsm_sequencer.sv" -match "*'NUM_PORTS'*"
lint_off -rule VARHIDDEN -file "*rtl/sequencer/hsm_seq_horizon.sv" -match "*'NUM_PORTS'*"
lint_off -rule VARHIDDEN -file "*rtl/sequencer/hsm_sequencer_chk.sv" -match "*'NUM_PORTS'*"
