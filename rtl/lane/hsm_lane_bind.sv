// ============================================================================
// hsm_lane_bind.sv : checker binds of the lane units
// ============================================================================

bind hsm_lane hsm_lane_chk u_lane_chk (
    .clk(clk),
    .rst_n(rst_n),
    .cmd_valid(cmd.valid),
    .cmd_ready(cmd.ready),
    .in_valid(in_valid),
    .in_ready(in_ready),
    .out_push(out_push),
    .out_ready(out_ready),
    .evt_valid(events.valid),
    .evt_ready(events.ready),
    .evt(events.evt),
    .emit(u_matcher.emit),
    .sweep_emit(u_matcher.sweep.emit),
    .cancel_emit(u_matcher.cancel.emit),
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
      u_matcher.cancel_store.quad_read
    }),
    .record_writes({
      u_matcher.own_store.write,
      u_matcher.sweep_store.write,
      u_matcher.cancel_store.write,
      u_matcher.post_valid && u_matcher.post.rec_write
    }),
    .level_reads({
      u_matcher.own_ladder.read,
      u_matcher.sweep_ladder.read,
      u_matcher.cancel_ladder.read,
      u_matcher.sweep_ladder.quad_read
    }),
    .row_write_meets(ladder.row_read && ladder.bit_write && (u_ladder.bit_row == u_ladder.read_row)),
    .row_write_own_level(ladder.bit_level == ladder.row_level),
    .level_writes({
      u_matcher.own_ladder.write,
      u_matcher.sweep_ladder.write,
      u_matcher.cancel_ladder.write,
      u_matcher.post_valid && u_matcher.post.level_write
    })
);

bind hsm_lane_bank hsm_lane_bank_chk #(
    .QUEUE_DEPTH(QUEUE_DEPTH),
    .ROOM_W     (ROOM_W)
) u_bank_chk (
    .clk  (clk),
    .rst_n(rst_n),
    .read (read),
    .write(write),
    .room (room)
);

bind hsm_free_queue hsm_free_queue_chk #(
    .TAIL_DEPTH  (TAIL_DEPTH),
    .WORDS       (WORDS),
    .TAIL_COUNT_W(TAIL_COUNT_W),
    .WORD_COUNT_W(WORD_COUNT_W)
) u_free_chk (
    .clk       (clk),
    .rst_n     (rst_n),
    .pop       (pop),
    .out_valid (out_valid),
    .refill    (refill),
    .spill     (spill),
    .tail_count(tail_count),
    .words     (words)
);

bind hsm_order_store hsm_order_store_chk u_store_chk (
    .clk(clk),
    .rst_n(rst_n),
    .alloc_take(port.alloc_take),
    .alloc_valid(port.alloc_valid),
    .alloc_slot_valid(valid_rows[ROW_W'(port.alloc_entry.slot >> BIT_W)][port.alloc_entry.slot[BIT_W-1:0]]),
    .valid_set(port.valid_set),
    .valid_clear(port.valid_clear),
    .same_slot(port.valid_set_slot == port.valid_clear_slot),
    .free_push(port.free_push),
    .free_slot_valid (valid_rows[ROW_W'(port.free_entry.slot >> BIT_W)][port.free_entry.slot[BIT_W-1:0]])
);
