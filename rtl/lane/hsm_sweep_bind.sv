// ============================================================================
// hsm_sweep_bind.sv : implied fill checker bind of the sweep
// ============================================================================

bind hsm_sweep_implied hsm_sweep_chk u_sweep_chk (
    .clk(clk),
    .rst_n(rst_n),
    .go(go),
    .start(start),
    .owned(owned),
    .cand_instr(implied.cand_instr),
    .aggressor_instr(sweep.instr),
    .requests          (store.read || store.write || store.valid_clear || store.free_push ||
                        ladder.read || ladder.write || ladder.row_read || ladder.bit_write ||
                        ladder.best_write),
    .emit(emit),
    .latch(latch),
    .trusted(trusted),
    .cand_valid(implied.cand_valid),
    .cand_reach(hsm_lane_pkg::reaches(sweep.side, sweep.limit, implied.cand_level)),
    .cand_ahead(!bound_valid || better(sweep.side, implied.cand_level, bound_level)),
    .fill(fill_step),
    .qty(qty),
    .remaining(remaining),
    .shown_a(rec[0].visible),
    .shown_b(rec[1].visible),
    .head_reads({store.read && record_due_n[1], store.read && record_due_n[0]}),
    .links_pending((u_port.job_tail & ~u_port.issue_tail) | (u_port.job_qty & ~u_port.issue_qty)),
    .done(done),
    .jobs_idle(jobs_idle),
    .pending(u_held.pending),
    .free_push(store.free_push),
    .free_second(u_port.issue_free[1]),
    .free_first_pending(u_port.job_free[0])
);
