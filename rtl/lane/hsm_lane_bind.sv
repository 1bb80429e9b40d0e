// ============================================================================
// hsm_lane_bind.sv : checker binds of the lane units
// ============================================================================

bind hsm_lane hsm_lane_chk #(
    .LANE_SLOTS (LANE_SLOTS),
    .OUT_RESERVE(OUT_RESERVE)
) u_lane_chk (
    .clk(clk),
    .rst_n(rst_n),
    .cmd_valid(cmd.valid),
    .cmd_ready(cmd.ready),
    .in_valid(in_valid),
    .in_ready(in_ready),
    .out_push(out_push),
    .out_room(out_room),
    .out_ready(out_ready),
    .evt_valid(events.valid),
    .evt_ready(events.ready),
    .evt(events.evt),
    .emit(u_matcher.emit),
    .sweep_emit(u_matcher.sweep.emit),
    .cancel_emit(u_matcher.cancel.emit),
    .uncross_emit(u_matcher.uncross.emit),
    .post_valid(u_matcher.post_valid),
    .post_emit(u_matcher.post.emit),
    .quiet(quiet),
    .cancel_start(u_matcher.cancel.start_order || u_matcher.cancel.start_mass),
    .cancel_idle(u_matcher.u_cancel.state == 0),
    .cancel_done(u_matcher.cancel.done),
    .record_reads({
      u_matcher.own_store.read,
      u_matcher.sweep_store.read,
      u_matcher.cancel_store.read,
      u_matcher.cancel_store.quad_read,
      u_matcher.uncross_store.read
    }),
    .record_writes({
      u_matcher.own_store.write,
      u_matcher.sweep_store.write,
      u_matcher.cancel_store.write,
      u_matcher.uncross_store.write,
      u_matcher.post_valid && u_matcher.post.rec_write
    }),
    .level_reads({
      u_matcher.own_ladder.read || (u_matcher.own_ladder.read_occupied && u_ladder.row_occupied),
      u_matcher.sweep_ladder.read,
      u_matcher.cancel_ladder.read,
      u_matcher.sweep_ladder.quad_read,
      u_matcher.uncross_ladder.read,
      u_matcher.uncross_ladder.quad_read
    }),
    .row_write_meets(ladder.row_read && ladder.bit_write && (u_ladder.bit_row == u_ladder.read_row)),
    .row_write_own_level(ladder.bit_level == ladder.row_level),
    .best_lookup(u_matcher.u_command.looking || u_matcher.u_cancel.rec_load ||
                 u_matcher.u_uncross.result_valid || u_matcher.u_command.tops_owns),
    .best_writes({
      u_matcher.own_ladder.best_write,
      u_matcher.sweep_ladder.best_write,
      u_matcher.cancel_ladder.best_write,
      u_matcher.uncross_ladder.best_write
    }),
    .engine_best_write(u_matcher.own_ladder.best_write || u_matcher.sweep_ladder.best_write ||
                       u_matcher.cancel_ladder.best_write || u_matcher.uncross_ladder.best_write),
    .bit_writes({
      u_matcher.own_ladder.bit_write,
      u_matcher.sweep_ladder.bit_write,
      u_matcher.cancel_ladder.bit_write,
      u_matcher.uncross_ladder.bit_write
    }),
    .owner_flags({u_matcher.sweep_owns, u_matcher.cancel_owns, u_matcher.uncross_owns}),
    .trailing_best_write(u_matcher.post_valid && u_matcher.post.best_write),
    .order_check(u_matcher.u_cancel.state == 4'd3),
    .order_checks_agree({
      u_matcher.u_cancel.mass || (u_matcher.u_cancel.check_stale ===
       (!u_matcher.u_cancel.slot_valid ||
        (u_matcher.u_cancel.rec.gen != u_matcher.u_cancel.target.gen))),
      u_matcher.u_cancel.check_not_owner ===
       ((u_matcher.u_cancel.rec.session != u_matcher.u_command.cmd.session) &&
        !(u_matcher.u_command.cmd.priv_firm &&
          (u_matcher.u_command.cmd.firm == u_matcher.u_cancel.rec.firm))),
      u_matcher.u_cancel.check_mismatch ===
       ((u_matcher.u_command.cmd.op == hsm_pkg::CMD_REPLACE) &&
        (u_matcher.u_cancel.rec.instr != u_matcher.u_command.cmd.local_instr)),
      u_matcher.u_cancel.check_keep ===
       (!u_matcher.u_cancel.removes &&
        (u_matcher.u_command.cmd.level == u_matcher.u_cancel.rec.level) &&
        (u_matcher.u_command.cmd.quantity < u_matcher.u_cancel.rec.open)),
      u_matcher.u_cancel.check_alone === u_matcher.u_cancel.rec_alone
    }),
    .level_writes({
      u_matcher.own_ladder.write,
      u_matcher.sweep_ladder.write,
      u_matcher.cancel_ladder.write,
      u_matcher.uncross_ladder.write,
      u_matcher.post_valid && u_matcher.post.level_write
    }),
    .alloc_take(store.alloc_take),
    .alloc_slot(store.alloc_entry.slot),
    .alloc_gen(store.alloc_entry.gen),
    .free_push(store.free_push),
    .free_slot(store.free_entry.slot),
    .free_gen(store.free_entry.gen),
    .tops_waiting(u_matcher.u_command.tops_state && !u_matcher.u_command.tops_owns),
    .tops_start(implied.tops_start),
    .tops_owns(implied.tops_owns),
    .tops_done(implied.tops_done),
    .book_settled(u_matcher.book_settled),
    .book_write(store.write || store.valid_set || store.valid_clear || ladder.write ||
                ladder.bit_write || ladder.best_write),
    .queue_count(u_matcher.queue_count),
    .queue_push(u_matcher.queue_push),
    .queue_accept(u_matcher.u_queue.in_ready),
    .queue_marks(u_matcher.marks_queued),
    .queue_turn(u_matcher.turn),
    .queue_pop(u_matcher.queue_pop),
    .step_go(implied.go)
);

bind hsm_uncross hsm_uncross_chk u_uncross_chk (
    .clk         (clk),
    .rst_n       (rst_n),
    .start       (port.start),
    .idle        (state == S_IDLE),
    .ending      (state == S_DONE),
    .search_start(search_start),
    .search_busy (search_busy),
    .result_valid(result_valid),
    .gather_idle (gather_idle),
    .gather_push (u_gather.sum_valid),
    .gather_room (u_gather.fifo_ready),
    .done        (port.done),
    .fill        (port.emit && (port.evt.kind == hsm_pkg::EVT_FILL)),
    .fill_qty    (fill_qty),
    .left        (left),
    .volume_high (volume[40:32]),
    .row_found   (ladder.row_found),
    .empty_step  (port.go && (state == S_EMPTY) && !left_done),
    .level_read  (ladder.read),
    .to_level    (state_n == S_LEVEL),
    .bit_clear   (ladder.bit_write),
    .to_empty    ((state_n == S_EMPTY) && ((state != S_EMPTY) || (side_sel_n != side_sel))),
    .record_read (record_read),
    .engine_read (engine_read),
    .level_head  (port.head_read),
    .record_slot (record_slot),
    .engine_slot (engine_slot),
    .slot_clear  (store.valid_clear),
    .engine_clear(engine_clear)
);
