// ============================================================================
// hsm_implied_bind.sv : checker bind of the implied unit
// ============================================================================

// The fetch state is named by its value, 2, because a bind cannot reach the
// state type of the tops step
bind hsm_implied hsm_implied_chk #(
    .SLOTS       (SLOTS),
    .SLOT_INDEX_W(SLOT_INDEX_W)
) u_implied_chk (
    .clk            (clk),
    .rst_n          (rst_n),
    .cfg_relation   (cfg_relation),
    .cfg_idle       (cfg_idle),
    .go             (port.go),
    .tops_start     (port.tops_start),
    .quick_arm      (port.quick_arm),
    .quick_start    (u_tops.quick_start),
    .pending        (u_tops.quick_pend),
    .tops_owns      (port.tops_owns),
    .tops_done      (port.tops_done),
    .tops_fetch     (port.tops_fetch),
    .tops_hold      (port.tops_hold),
    .tops_hold_next (port.tops_hold_next),
    .source_read    (u_tops.advance),
    .tops_emit      (port.tops_emit),
    .tops_evt       (port.tops_evt),
    .fetch_read     (port.fetch_read),
    .fetch_look     (u_tops.state == 3'd2),
    .fetch_instr    (port.fetch_instr),
    .best_instr     (book.best_instr),
    .marks_clear    (marks_clear),
    .busy           ((u_tops.state != 3'd0) || u_tops.starting),
    .level_write    (book.write),
    .level_instr    (book.write_instr),
    .best_write     (book.best_write),
    .best_target    (book.best_write_instr),
    .dirty          (port.dirty),
    .settled        (port.settled),
    .quiet          (quiet),
    .related        (port.related),
    .slot_used      (slot_used),
    .slot_instrument(slot_instrument),
    .rank           (rank)
);

// Slot picks of the tops step, idle pool and step pool
bind hsm_implied_tops hsm_implied_pick_chk #(
    .SLOTS       (SLOTS),
    .SLOT_INDEX_W(SLOT_INDEX_W)
) u_idle_pick_chk (
    .clk      (clk),
    .rst_n    (rst_n),
    .pool     (g_pick[0].u_pick.pool),
    .rank_slot(g_pick[0].u_pick.rank_slot),
    .found    (g_pick[0].u_pick.found),
    .slot     (g_pick[0].u_pick.slot),
    .rest     (g_pick[0].u_pick.rest),
    .few      (g_pick[0].u_pick.few)
);

bind hsm_implied_tops hsm_implied_pick_chk #(
    .SLOTS       (SLOTS),
    .SLOT_INDEX_W(SLOT_INDEX_W)
) u_step_pick_chk (
    .clk      (clk),
    .rst_n    (rst_n),
    .pool     (g_pick[1].u_pick.pool),
    .rank_slot(g_pick[1].u_pick.rank_slot),
    .found    (g_pick[1].u_pick.found),
    .slot     (g_pick[1].u_pick.slot),
    .rest     (g_pick[1].u_pick.rest),
    .few      (g_pick[1].u_pick.few)
);
