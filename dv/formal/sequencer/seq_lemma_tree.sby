# ============================================================================
# seq_lemma_tree.sby : horizon tree against the watermarks
# ============================================================================

[options]
mode prove
depth 4

[engines]
smtbmc yices

[script]
read_slang -D SEQ_PROVE_TREE --top seq_formal hsm_pkg.sv hsm_port_if.sv hsm_seq_if.sv hsm_cfg_if.sv hsm_stat_if.sv hsm_mirror_if.sv hsm_clock_gate.sv hsm_seq_horizon.sv hsm_sequencer.sv seq_formal.sv
prep -top seq_formal
# The compare matrix takes the engine clock in place of its gated clock,
# because the engines take one clock. Each of its flops keeps the enable
# |head_valid, which the gate enable covers.
delete w:*compare_clk %ci1:+[Y] c:* %i
connect -set u_sequencer.compare_clk clk
opt_clean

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
dv/formal/sequencer/seq_formal.sv
