// ============================================================================
// hsm_order_store_bind.sv : checker binds of the order store
// ============================================================================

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

bind hsm_order_store hsm_order_store_chk #(
    .LANE_SLOTS(LANE_SLOTS)
) u_store_chk (
    .clk(clk),
    .rst_n(rst_n),
    .alloc_take(port.alloc_take),
    .alloc_valid(port.alloc_valid),
    .alloc_none(port.alloc_none),
    .alloc_slot(port.alloc_entry.slot),
    .alloc_gen(port.alloc_entry.gen),
    .alloc_slot_valid(valid_rows[ROW_W'(port.alloc_entry.slot >> BIT_W)][port.alloc_entry.slot[BIT_W-1:0]]),
    .valid_set(port.valid_set),
    .valid_clear(port.valid_clear),
    .same_slot(port.valid_set_slot == port.valid_clear_slot),
    .free_push(port.free_push),
    .free_slot(port.free_entry.slot),
    .free_gen(port.free_entry.gen),
    .free_slot_valid (valid_rows[ROW_W'(port.free_entry.slot >> BIT_W)][port.free_entry.slot[BIT_W-1:0]]),
    .occupancy(occupancy)
);
