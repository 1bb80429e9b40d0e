// ============================================================================
// hsm_sequencer_bind.sv : binds the sequencer checker
// ============================================================================

bind hsm_sequencer hsm_sequencer_chk #(
    .NUM_PORTS(NUM_PORTS)
) u_sequencer_chk (
    .clk          (clk),
    .rst_n        (rst_n),
    .run          (cfg.run),
    .seq_base_load(cfg.seq_base_load),
    .seq_base     (cfg.seq_base),
    .tod          (tod),
    .hold_window  (cfg.hold_window),
    .head_valid   (head_valid),
    .head         (head),
    .mark         (leaf_key),
    .active       (active),
    .pop          (pop),
    .out_valid    (out_valid),
    .out_data     (out_data),
    .journal_ready(out.journal_ready),
    .router_ready (out.router_ready),
    .fire         (out.fire),
    .tod_stage    (tod_q),
    .tod_high     (tod_high_q),
    .tod_high_less(tod_high_less_q),
    .limit_low    (limit_low_q),
    .limit_borrow (limit_borrow_q),
    .limit        (limit_q),
    .limit_valid  (limit_valid_q),
    .time_flag    (time_q),
    .standby      (mirror.standby),
    .replay_valid (mirror.replay_valid),
    .replay_port  (mirror.replay_port),
    .replay_ts    (mirror.replay.key_ts)
);
