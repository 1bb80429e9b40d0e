// ============================================================================
// hsm_hold_open_bind.sv : hold checker binds of open cases
// ============================================================================

// These buses change while their valid is low, and their drivers are not
// yet fixed: the table window requests of hsm_csr, the table copy fields of
// hsm_router and the outputs of hsm_sweep and hsm_uncross. The binds are
// kept out of rtl/hsm_chk.f, so that they fail only the tests listed in
// dv/known_issues.txt, which read this file through
// dv/tests/hsm_tb_hold_open.f.

// ============================================================================
// Buses between units at the top level
// ============================================================================

// Instrument table window, registers to router

bind hsm_top hsm_hold_chk #(
    .WIDTH(1 + hsm_pkg::INSTR_W + hsm_pkg::INSTR_ENTRY_W + 1)
) u_hold_instr_request (
    .clk  (clk),
    .rst_n(rst_n),
    .valid(instr_table.req),
    .data ({instr_table.write, instr_table.addr, instr_table.wdata})
);

// ============================================================================
// Ingress port to sequencer and register block
// ============================================================================

bind hsm_ingress hsm_hold_chk #(
    .WIDTH(1 + hsm_pkg::LOCAL_SESSION_W + hsm_pkg::SESSION_ENTRY_W + $bits(
        hsm_pkg::session_flags_t
    ))
) u_hold_session_request (
    .clk  (clk),
    .rst_n(rst_n),
    .valid(session_table.req),
    .data ({session_table.write, session_table.addr, session_table.wdata})
);

// ============================================================================
// Router to lane and lane to merger
// ============================================================================

bind hsm_lane hsm_hold_chk #(
    .WIDTH(hsm_pkg::LOCAL_INSTR_W + hsm_pkg::INSTR_W + hsm_pkg::PRICE_W)
) u_hold_cfg (
    .clk  (clk),
    .rst_n(rst_n),
    .valid(cmd.cfg_write),
    .data ({cmd.cfg_local, cmd.cfg_instrument, cmd.cfg_base})
);

// ============================================================================
// Sweep and uncross engines
// ============================================================================

bind hsm_matcher hsm_hold_chk #(
    .WIDTH(hsm_pkg::QTY_W + 2)
) u_hold_sweep_result (
    .clk  (clk),
    .rst_n(rst_n),
    .valid(sweep.done),
    .data ({sweep.remaining, sweep.stopped, sweep.refused})
);

bind hsm_matcher hsm_hold_chk #(
    .WIDTH(hsm_pkg::EVENT_W)
) u_hold_sweep_event (
    .clk  (clk),
    .rst_n(rst_n),
    .valid(sweep.emit),
    .data (sweep.evt)
);

bind hsm_matcher hsm_hold_chk #(
    .WIDTH(hsm_pkg::EVENT_W)
) u_hold_uncross_event (
    .clk  (clk),
    .rst_n(rst_n),
    .valid(uncross.emit),
    .data (uncross.evt)
);

// Sweep book requests

bind hsm_matcher hsm_hold_chk #(
    .WIDTH(hsm_pkg::SLOT_W)
) u_hold_sweep_store_read (
    .clk  (clk),
    .rst_n(rst_n),
    .valid(sweep_store.read),
    .data (sweep_store.read_slot)
);

bind hsm_matcher hsm_hold_chk #(
    .WIDTH(hsm_pkg::SLOT_W + hsm_lane_pkg::REC_SLICES + $bits(hsm_lane_pkg::record_t))
) u_hold_sweep_store_write (
    .clk  (clk),
    .rst_n(rst_n),
    .valid(sweep_store.write),
    .data ({sweep_store.write_slot, sweep_store.write_mask, sweep_store.write_record})
);

bind hsm_matcher hsm_hold_chk #(
    .WIDTH(hsm_pkg::SLOT_W)
) u_hold_sweep_store_valid_clear (
    .clk  (clk),
    .rst_n(rst_n),
    .valid(sweep_store.valid_clear),
    .data (sweep_store.valid_clear_slot)
);

bind hsm_matcher hsm_hold_chk #(
    .WIDTH($bits(hsm_lane_pkg::free_entry_t))
) u_hold_sweep_store_free (
    .clk  (clk),
    .rst_n(rst_n),
    .valid(sweep_store.free_push),
    .data (sweep_store.free_entry)
);

bind hsm_matcher hsm_hold_chk #(
    .WIDTH(hsm_pkg::LOCAL_INSTR_W + 1 + hsm_pkg::LEVEL_W)
) u_hold_sweep_ladder_read (
    .clk  (clk),
    .rst_n(rst_n),
    .valid(sweep_ladder.read || sweep_ladder.read_occupied),
    .data ({sweep_ladder.read_instr, sweep_ladder.read_side, sweep_ladder.read_level})
);

bind hsm_matcher hsm_hold_chk #(
    .WIDTH(hsm_pkg::LOCAL_INSTR_W + 1 + hsm_pkg::LEVEL_W + $bits(hsm_lane_pkg::level_t))
) u_hold_sweep_ladder_write (
    .clk(clk),
    .rst_n(rst_n),
    .valid(sweep_ladder.write),
    .data({
      sweep_ladder.write_instr,
      sweep_ladder.write_side,
      sweep_ladder.write_level,
      sweep_ladder.write_entry
    })
);

bind hsm_matcher hsm_hold_chk #(
    .WIDTH(4 + hsm_pkg::LOCAL_INSTR_W + 1 + 4 * hsm_pkg::LEVEL_W)
) u_hold_sweep_ladder_quad (
    .clk(clk),
    .rst_n(rst_n),
    .valid(sweep_ladder.quad_read),
    .data({
      sweep_ladder.quad_mask,
      sweep_ladder.quad_instr,
      sweep_ladder.quad_side,
      sweep_ladder.quad_level[0],
      sweep_ladder.quad_level[1],
      sweep_ladder.quad_level[2],
      sweep_ladder.quad_level[3]
    })
);

bind hsm_matcher hsm_hold_chk #(
    .WIDTH(hsm_pkg::LOCAL_INSTR_W + 1 + hsm_pkg::LEVEL_W)
) u_hold_sweep_ladder_row (
    .clk  (clk),
    .rst_n(rst_n),
    .valid(sweep_ladder.row_read),
    .data ({sweep_ladder.row_instr, sweep_ladder.row_side, sweep_ladder.row_level})
);

bind hsm_matcher hsm_hold_chk #(
    .WIDTH(1 + hsm_pkg::LOCAL_INSTR_W + 1 + hsm_pkg::LEVEL_W)
) u_hold_sweep_ladder_bit (
    .clk(clk),
    .rst_n(rst_n),
    .valid(sweep_ladder.bit_write),
    .data({
      sweep_ladder.bit_value, sweep_ladder.bit_instr, sweep_ladder.bit_side, sweep_ladder.bit_level
    })
);

bind hsm_matcher hsm_hold_chk #(
    .WIDTH(hsm_pkg::LOCAL_INSTR_W + 1 + $bits(hsm_lane_pkg::best_t))
) u_hold_sweep_ladder_best (
    .clk(clk),
    .rst_n(rst_n),
    .valid(sweep_ladder.best_write),
    .data({
      sweep_ladder.best_write_instr, sweep_ladder.best_write_side, sweep_ladder.best_write_value
    })
);

// Uncross book requests

bind hsm_matcher hsm_hold_chk #(
    .WIDTH(hsm_pkg::SLOT_W)
) u_hold_uncross_store_read (
    .clk  (clk),
    .rst_n(rst_n),
    .valid(uncross_store.read),
    .data (uncross_store.read_slot)
);

bind hsm_matcher hsm_hold_chk #(
    .WIDTH(hsm_pkg::SLOT_W + hsm_lane_pkg::REC_SLICES + $bits(hsm_lane_pkg::record_t))
) u_hold_uncross_store_write (
    .clk  (clk),
    .rst_n(rst_n),
    .valid(uncross_store.write),
    .data ({uncross_store.write_slot, uncross_store.write_mask, uncross_store.write_record})
);

bind hsm_matcher hsm_hold_chk #(
    .WIDTH(hsm_pkg::SLOT_W)
) u_hold_uncross_store_valid_clear (
    .clk  (clk),
    .rst_n(rst_n),
    .valid(uncross_store.valid_clear),
    .data (uncross_store.valid_clear_slot)
);

bind hsm_matcher hsm_hold_chk #(
    .WIDTH($bits(hsm_lane_pkg::free_entry_t))
) u_hold_uncross_store_free (
    .clk  (clk),
    .rst_n(rst_n),
    .valid(uncross_store.free_push),
    .data (uncross_store.free_entry)
);

bind hsm_matcher hsm_hold_chk #(
    .WIDTH(hsm_pkg::LOCAL_INSTR_W + 1 + hsm_pkg::LEVEL_W)
) u_hold_uncross_ladder_read (
    .clk  (clk),
    .rst_n(rst_n),
    .valid(uncross_ladder.read || uncross_ladder.read_occupied),
    .data ({uncross_ladder.read_instr, uncross_ladder.read_side, uncross_ladder.read_level})
);

bind hsm_matcher hsm_hold_chk #(
    .WIDTH(hsm_pkg::LOCAL_INSTR_W + 1 + hsm_pkg::LEVEL_W + $bits(hsm_lane_pkg::level_t))
) u_hold_uncross_ladder_write (
    .clk(clk),
    .rst_n(rst_n),
    .valid(uncross_ladder.write),
    .data({
      uncross_ladder.write_instr,
      uncross_ladder.write_side,
      uncross_ladder.write_level,
      uncross_ladder.write_entry
    })
);

bind hsm_matcher hsm_hold_chk #(
    .WIDTH(4 + hsm_pkg::LOCAL_INSTR_W + 1 + 4 * hsm_pkg::LEVEL_W)
) u_hold_uncross_ladder_quad (
    .clk(clk),
    .rst_n(rst_n),
    .valid(uncross_ladder.quad_read),
    .data({
      uncross_ladder.quad_mask,
      uncross_ladder.quad_instr,
      uncross_ladder.quad_side,
      uncross_ladder.quad_level[0],
      uncross_ladder.quad_level[1],
      uncross_ladder.quad_level[2],
      uncross_ladder.quad_level[3]
    })
);

bind hsm_matcher hsm_hold_chk #(
    .WIDTH(hsm_pkg::LOCAL_INSTR_W + 1 + hsm_pkg::LEVEL_W)
) u_hold_uncross_ladder_row (
    .clk  (clk),
    .rst_n(rst_n),
    .valid(uncross_ladder.row_read),
    .data ({uncross_ladder.row_instr, uncross_ladder.row_side, uncross_ladder.row_level})
);

bind hsm_matcher hsm_hold_chk #(
    .WIDTH(1 + hsm_pkg::LOCAL_INSTR_W + 1 + hsm_pkg::LEVEL_W)
) u_hold_uncross_ladder_bit (
    .clk(clk),
    .rst_n(rst_n),
    .valid(uncross_ladder.bit_write),
    .data({
      uncross_ladder.bit_value,
      uncross_ladder.bit_instr,
      uncross_ladder.bit_side,
      uncross_ladder.bit_level
    })
);

bind hsm_matcher hsm_hold_chk #(
    .WIDTH(hsm_pkg::LOCAL_INSTR_W + 1 + $bits(hsm_lane_pkg::best_t))
) u_hold_uncross_ladder_best (
    .clk(clk),
    .rst_n(rst_n),
    .valid(uncross_ladder.best_write),
    .data({
      uncross_ladder.best_write_instr,
      uncross_ladder.best_write_side,
      uncross_ladder.best_write_value
    })
);
