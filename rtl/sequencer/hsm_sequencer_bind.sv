// ============================================================================
// hsm_sequencer_bind.sv : binds the sequencer checker
// ============================================================================

bind hsm_sequencer hsm_sequencer_chk u_sequencer_chk (
    .clk          (clk),
    .rst_n        (rst_n),
    .run          (cfg.run),
    .seq_base_load(cfg.seq_base_load),
    .seq_base     (cfg.seq_base),
    .head_valid   (head_valid),
    .head         (head),
    .pop          (pop),
    .out_valid    (out_valid),
    .out_data     (out_data),
    .fire         (out.fire)
);
