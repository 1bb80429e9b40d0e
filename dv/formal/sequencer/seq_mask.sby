# ============================================================================
# seq_mask.sby : proof that a release never sees the held mask_q
# ============================================================================
# make formal runs it from the repository root as
#   sby -f -d build/formal/seq_mask dv/formal/sequencer/seq_mask.sby

[options]
mode prove
depth 3

[engines]
smtbmc yices

[script]
read_slang --top seq_mask_top hsm_pkg.sv hsm_port_if.sv hsm_seq_if.sv hsm_cfg_if.sv hsm_stat_if.sv hsm_mirror_if.sv hsm_clock_gate.sv hsm_seq_horizon.sv hsm_sequencer.sv seq_mask_check.sv seq_mask_bind.sv seq_mask_top.sv
prep -top seq_mask_top
# The compare matrix and its clock gate reach no assertion of this proof,
# so prep removes them.

[files]
rtl/pkg/hsm_pkg.sv
rtl/if/hsm_port_if.sv
rtl/if/hsm_seq_if.sv
rtl/if/hsm_cfg_if.sv
rtl/if/hsm_stat_if.sv
rtl/if/hsm_mirror_if.sv
rtl/lib/hsm_clock_gate.sv
rtl/sequencer/hsm_seq_horizon.sv
rtl/sequencer/hsm_sequencer.sv
dv/formal/sequencer/seq_mask_check.sv
dv/formal/sequencer/seq_mask_bind.sv
dv/formal/sequencer/seq_mask_top.sv
