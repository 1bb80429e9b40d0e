// ============================================================================
// seq_mask_bind.sv : mask proof checker bound into the sequencer
// ============================================================================

bind hsm_sequencer seq_mask_check u_mask_check (
    .clk         (clk),
    .rst_n       (rst_n),
    .head_q      (head_q),
    .active      (active),
    .head_next   (head_next),
    .horizon_mask(horizon_mask),
    .missing_q   (missing_q)
);
