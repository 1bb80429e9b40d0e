// ============================================================================
// hsm_hold_bind.sv : hold checker binds of the unit buses
// ============================================================================

// ============================================================================
// FIFO heads
// ============================================================================

bind hsm_fifo_flop hsm_hold_chk #(
    .WIDTH(WIDTH)
) u_hold_head (
    .clk  (clk),
    .rst_n(rst_n),
    .valid(out_valid),
    .data (out_data)
);

bind hsm_fifo_ram hsm_hold_chk #(
    .WIDTH(WIDTH)
) u_hold_head (
    .clk  (clk),
    .rst_n(rst_n),
    .valid(out_valid),
    .data (out_data)
);

// ============================================================================
// Outputs of hsm_top
// ============================================================================

// Execution reports and market data
// A channel closed by its ACTIVITY enable shows its waiting beat with the
// valid low, so those cycles are not checked.

bind hsm_top hsm_hold_chk #(
    .WIDTH(hsm_pkg::BEAT_W + 1)
) u_hold_rpt (
    .clk  (clk),
    .rst_n(rst_n),
    .valid(rpt_tvalid || (report_axis.tvalid && !report_open)),
    .data ({rpt_tdata, rpt_tlast})
);

bind hsm_top hsm_hold_chk #(
    .WIDTH(hsm_pkg::BEAT_W + 1)
) u_hold_md (
    .clk  (clk),
    .rst_n(rst_n),
    .valid(md_tvalid || (md_axis.tvalid && !md_open)),
    .data ({md_tdata, md_tlast})
);

// Journal write address and data

bind hsm_top hsm_hold_chk #(
    .WIDTH(hsm_pkg::AXI_ID_W + hsm_pkg::AXI_ADDR_W + 8 + 3 + 2)
) u_hold_jrn_aw (
    .clk  (clk),
    .rst_n(rst_n),
    .valid(jrn_awvalid),
    .data ({jrn_awid, jrn_awaddr, jrn_awlen, jrn_awsize, jrn_awburst})
);

bind hsm_top hsm_hold_chk #(
    .WIDTH(hsm_pkg::AXI_DATA_W + hsm_pkg::AXI_STRB_W + 1)
) u_hold_jrn_w (
    .clk  (clk),
    .rst_n(rst_n),
    .valid(jrn_wvalid),
    .data ({jrn_wdata, jrn_wstrb, jrn_wlast})
);

// APB read data, valid in the cycle a read completes

bind hsm_top hsm_hold_chk #(
    .WIDTH(hsm_pkg::APB_DATA_W)
) u_hold_apb_read (
    .clk  (clk),
    .rst_n(rst_n),
    .valid(apb_psel && apb_penable && apb_pready && !apb_pwrite),
    .data (apb_prdata)
);

// ============================================================================
// Buses between units at the top level
// ============================================================================

// Sequencer to journal and router

bind hsm_top hsm_hold_chk #(
    .WIDTH($bits(hsm_pkg::seq_msg_t))
) u_hold_sequenced (
    .clk  (clk),
    .rst_n(rst_n),
    .valid(sequenced.valid),
    .data (sequenced.data)
);

// Router to merger

bind hsm_top hsm_hold_chk #(
    .WIDTH($bits(hsm_pkg::order_entry_t))
) u_hold_order (
    .clk  (clk),
    .rst_n(rst_n),
    .valid(order.valid),
    .data (order.entry)
);

bind hsm_top hsm_hold_chk #(
    .WIDTH($bits(hsm_pkg::event_t))
) u_hold_direct (
    .clk  (clk),
    .rst_n(rst_n),
    .valid(direct_events.valid),
    .data (direct_events.evt)
);

// Merger to the output gates

bind hsm_top hsm_hold_chk #(
    .WIDTH(hsm_pkg::BEAT_W + 1)
) u_hold_report (
    .clk  (clk),
    .rst_n(rst_n),
    .valid(report_axis.tvalid),
    .data ({report_axis.tdata, report_axis.tlast})
);

bind hsm_top hsm_hold_chk #(
    .WIDTH(hsm_pkg::BEAT_W + 1)
) u_hold_md_stream (
    .clk  (clk),
    .rst_n(rst_n),
    .valid(md_axis.tvalid),
    .data ({md_axis.tdata, md_axis.tlast})
);

// Instrument table window, registers to router

bind hsm_top hsm_hold_chk #(
    .WIDTH(hsm_pkg::INSTR_ENTRY_W + 1)
) u_hold_instr_read (
    .clk  (clk),
    .rst_n(rst_n),
    .valid(instr_table.ack && !instr_table.write),
    .data (instr_table.rdata)
);

bind hsm_top hsm_hold_chk #(
    .WIDTH(1 + hsm_pkg::INSTR_W + hsm_pkg::INSTR_ENTRY_W + 1)
) u_hold_instr_request (
    .clk  (clk),
    .rst_n(rst_n),
    .valid(instr_table.req),
    .data ({instr_table.write, instr_table.addr, instr_table.wdata})
);

// Session table window, registers to the ingress ports. One register drives
// the fields of all 16 ports through the same assign, so the fields of port
// 0 are checked against the request of any port.

bind hsm_csr_tables hsm_hold_chk #(
    .WIDTH(1 + hsm_pkg::LOCAL_SESSION_W + SESS_TABLE_W)
) u_hold_session_request (
    .clk  (clk),
    .rst_n(rst_n),
    .valid(sess_req_q),
    .data ({session_tables[0].write, session_tables[0].addr, session_tables[0].wdata})
);

// Sequence base. The register drives the setting directly, and the
// sequencer and the mirror take it at the load pulse, so it may change only
// in the cycle after the setup cycle of a write to SEQ_BASE_LO or
// SEQ_BASE_HI.

bind hsm_csr hsm_hold_chk #(
    .WIDTH  (hsm_pkg::SEQ_W),
    .LATENCY(1)
) u_hold_seq_base (
    .clk  (clk),
    .rst_n(rst_n),
    .valid(apb.psel && !apb.penable && apb.pwrite &&
           ((apb.paddr == ADDR_SEQ_BASE_LO) || (apb.paddr == ADDR_SEQ_BASE_HI))),
    .data (cfg.seq_base)
);

// Register settings with a load strobe

bind hsm_top hsm_hold_chk #(
    .WIDTH(hsm_pkg::SEQ_W)
) u_hold_jrn_consumer (
    .clk  (clk),
    .rst_n(rst_n),
    .valid(cfg.jrn_consumer_load),
    .data (cfg.jrn_consumer)
);

bind hsm_top hsm_hold_chk #(
    .WIDTH(hsm_pkg::SESSION_W)
) u_hold_kill_session (
    .clk  (clk),
    .rst_n(rst_n),
    .valid(|cfg.kill_req),
    .data (cfg.kill_session)
);

// Counter strobes with a field

bind hsm_top hsm_hold_chk #(
    .WIDTH(hsm_pkg::PORT_W)
) u_hold_late_port (
    .clk  (clk),
    .rst_n(rst_n),
    .valid(stat.late),
    .data (stat.late_port)
);

bind hsm_top hsm_hold_chk #(
    .WIDTH(hsm_pkg::REASON_W)
) u_hold_reject_reason (
    .clk  (clk),
    .rst_n(rst_n),
    .valid(stat.reject),
    .data (stat.reject_reason)
);

// ============================================================================
// Ingress port to sequencer and register block
// ============================================================================

bind hsm_ingress hsm_hold_chk #(
    .WIDTH($bits(hsm_pkg::port_entry_t))
) u_hold_head (
    .clk  (clk),
    .rst_n(rst_n),
    .valid(port.head_valid),
    .data (port.head)
);

// Flags and token state of a session read. The entry part is waived below.

bind hsm_ingress hsm_hold_chk #(
    .WIDTH(hsm_pkg::SESSION_ENTRY_W + $bits(hsm_pkg::session_flags_t) - CONFIG_W)
) u_hold_session_read (
    .clk  (clk),
    .rst_n(rst_n),
    .valid(session_table.ack && !session_table.write),
    .data (session_table.rdata[hsm_pkg::SESSION_ENTRY_W+$bits(hsm_pkg::session_flags_t)-1:CONFIG_W])
);

// ============================================================================
// Router to lane and lane to merger
// ============================================================================

// The command and table copy inputs are checked on the engine clock, because
// the lane clock stops while the lane is disabled and the router drives them
// in every cycle.

bind hsm_lane hsm_hold_chk #(
    .WIDTH(hsm_pkg::LANE_CMD_W)
) u_hold_cmd (
    .clk  (hsm_top.clk),
    .rst_n(rst_n),
    .valid(cmd.valid),
    .data (cmd.cmd)
);

bind hsm_lane hsm_hold_chk #(
    .WIDTH(hsm_pkg::LOCAL_INSTR_W + hsm_pkg::INSTR_W + hsm_pkg::PRICE_W)
) u_hold_cfg (
    .clk  (hsm_top.clk),
    .rst_n(rst_n),
    .valid(cmd.cfg_write),
    .data ({cmd.cfg_local, cmd.cfg_instrument, cmd.cfg_base})
);

bind hsm_lane hsm_hold_chk #(
    .WIDTH(hsm_pkg::EVENT_W)
) u_hold_events (
    .clk  (clk),
    .rst_n(rst_n),
    .valid(events.valid),
    .data (events.evt)
);

// ============================================================================
// Lane command FIFO to matcher, matcher to ladder
// ============================================================================

bind hsm_lane hsm_hold_chk #(
    .WIDTH(hsm_pkg::LANE_CMD_W)
) u_hold_in (
    .clk  (clk),
    .rst_n(rst_n),
    .valid(in_valid),
    .data (in_cmd)
);

bind hsm_lane hsm_hold_chk #(
    .WIDTH(hsm_pkg::LOCAL_INSTR_W + 1 + $bits(hsm_lane_pkg::best_t))
) u_hold_forward (
    .clk  (clk),
    .rst_n(rst_n),
    .valid(forward_best),
    .data ({forward_instr, forward_side, forward_value})
);

bind hsm_matcher hsm_hold_chk #(
    .WIDTH($bits(hsm_lane_pkg::trail_t))
) u_hold_post (
    .clk  (clk),
    .rst_n(rst_n),
    .valid(post_valid),
    .data (post)
);

// ============================================================================
// Lane book ports
// ============================================================================

// Order store requests and results

bind hsm_lane hsm_hold_chk #(
    .WIDTH  (1),
    .LATENCY(1)
) u_hold_store_flag_result (
    .clk  (clk),
    .rst_n(rst_n),
    .valid(store.flag_read),
    .data (store.read_valid)
);

bind hsm_lane hsm_hold_chk #(
    .WIDTH($bits(hsm_lane_pkg::free_entry_t))
) u_hold_store_alloc (
    .clk  (clk),
    .rst_n(rst_n),
    .valid(store.alloc_valid),
    .data (store.alloc_entry)
);

bind hsm_lane hsm_hold_chk #(
    .WIDTH  (hsm_lane_pkg::SCAN_ROW_W),
    .LATENCY(1)
) u_hold_store_scan_bits (
    .clk  (clk),
    .rst_n(rst_n),
    .valid(store.scan_read),
    .data (store.scan_bits)
);

// Price ladder requests and results

bind hsm_lane hsm_hold_chk #(
    .WIDTH  (2 + hsm_pkg::LEVEL_W + hsm_pkg::NUM_LEVELS),
    .LATENCY(1)
) u_hold_ladder_row_result (
    .clk  (clk),
    .rst_n(rst_n),
    .valid(ladder.row_read),
    .data ({ladder.row_occupied, ladder.row_found, ladder.row_found_level, ladder.row_bits})
);

bind hsm_lane hsm_hold_chk #(
    .WIDTH  ($bits(hsm_lane_pkg::lane_instr_t)),
    .LATENCY(1)
) u_hold_ladder_table_entry (
    .clk  (clk),
    .rst_n(rst_n),
    .valid(ladder.table_read),
    .data (ladder.table_entry)
);

// ============================================================================
// Engine book requests
// ============================================================================

// Own requests

bind hsm_matcher hsm_hold_chk #(
    .WIDTH(hsm_pkg::SLOT_W)
) u_hold_own_store_read (
    .clk  (clk),
    .rst_n(rst_n),
    .valid(own_store.read),
    .data (own_store.read_slot)
);

bind hsm_matcher hsm_hold_chk #(
    .WIDTH(hsm_pkg::SLOT_W)
) u_hold_own_store_flag (
    .clk  (clk),
    .rst_n(rst_n),
    .valid(own_store.flag_read),
    .data (own_store.flag_slot)
);

bind hsm_matcher hsm_hold_chk #(
    .WIDTH(hsm_pkg::SLOT_W - hsm_lane_pkg::SCAN_BITS_W)
) u_hold_own_store_scan (
    .clk  (clk),
    .rst_n(rst_n),
    .valid(own_store.scan_read),
    .data (own_store.scan_row)
);

bind hsm_matcher hsm_hold_chk #(
    .WIDTH(hsm_pkg::SLOT_W + 4)
) u_hold_own_store_quad (
    .clk  (clk),
    .rst_n(rst_n),
    .valid(own_store.quad_read),
    .data ({own_store.quad_base, own_store.quad_mask})
);

bind hsm_matcher hsm_hold_chk #(
    .WIDTH(4 + hsm_pkg::LOCAL_INSTR_W + 1 + 4 * hsm_pkg::LEVEL_W)
) u_hold_own_ladder_quad (
    .clk(clk),
    .rst_n(rst_n),
    .valid(own_ladder.quad_read),
    .data({
      own_ladder.quad_mask,
      own_ladder.quad_instr,
      own_ladder.quad_side,
      own_ladder.quad_level[0],
      own_ladder.quad_level[1],
      own_ladder.quad_level[2],
      own_ladder.quad_level[3]
    })
);

bind hsm_matcher hsm_hold_chk #(
    .WIDTH(hsm_pkg::LOCAL_INSTR_W)
) u_hold_own_ladder_table (
    .clk  (clk),
    .rst_n(rst_n),
    .valid(own_ladder.table_read),
    .data (own_ladder.table_instr)
);

// Cancel requests

bind hsm_matcher hsm_hold_chk #(
    .WIDTH(hsm_pkg::SLOT_W)
) u_hold_cancel_store_valid_set (
    .clk  (clk),
    .rst_n(rst_n),
    .valid(cancel_store.valid_set),
    .data (cancel_store.valid_set_slot)
);

bind hsm_matcher hsm_hold_chk #(
    .WIDTH(hsm_pkg::LOCAL_INSTR_W + 1 + hsm_pkg::LEVEL_W + $bits(hsm_lane_pkg::level_t))
) u_hold_cancel_ladder_write (
    .clk(clk),
    .rst_n(rst_n),
    .valid(cancel_ladder.write),
    .data({
      cancel_ladder.write_instr,
      cancel_ladder.write_side,
      cancel_ladder.write_level,
      cancel_ladder.write_entry
    })
);

bind hsm_matcher hsm_hold_chk #(
    .WIDTH(4 + hsm_pkg::LOCAL_INSTR_W + 1 + 4 * hsm_pkg::LEVEL_W)
) u_hold_cancel_ladder_quad (
    .clk(clk),
    .rst_n(rst_n),
    .valid(cancel_ladder.quad_read),
    .data({
      cancel_ladder.quad_mask,
      cancel_ladder.quad_instr,
      cancel_ladder.quad_side,
      cancel_ladder.quad_level[0],
      cancel_ladder.quad_level[1],
      cancel_ladder.quad_level[2],
      cancel_ladder.quad_level[3]
    })
);

bind hsm_matcher hsm_hold_chk #(
    .WIDTH(hsm_pkg::LOCAL_INSTR_W + 1 + $bits(hsm_lane_pkg::best_t))
) u_hold_cancel_ladder_best (
    .clk(clk),
    .rst_n(rst_n),
    .valid(cancel_ladder.best_write),
    .data({
      cancel_ladder.best_write_instr, cancel_ladder.best_write_side, cancel_ladder.best_write_value
    })
);

// ============================================================================
// Uncross level totals to the price search
// ============================================================================

bind hsm_auction hsm_hold_chk #(
    .WIDTH(REF_W)
) u_hold_reference (
    .clk  (clk),
    .rst_n(rst_n),
    .valid(start),
    .data (ref_level)
);

// A side end is a beat of its own

bind hsm_auction hsm_hold_chk #(
    .WIDTH(1 + QUAD_W + 4 * LEVEL_TOTAL_W)
) u_hold_quad (
    .clk  (clk),
    .rst_n(rst_n),
    .valid(quad_valid || side_end),
    .data ({quad_side, quad_index, quad_total})
);

bind hsm_auction hsm_hold_chk #(
    .WIDTH(1 + hsm_pkg::LEVEL_W + 2 * CUM_W + 1)
) u_hold_result (
    .clk  (clk),
    .rst_n(rst_n),
    .valid(result_valid),
    .data ({crossed, price_level, volume, imbalance, surplus_side})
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

// Sweep book requests

bind hsm_matcher hsm_hold_chk #(
    .WIDTH(hsm_pkg::SLOT_W)
) u_hold_sweep_store_flag (
    .clk  (clk),
    .rst_n(rst_n),
    .valid(sweep_store.flag_read),
    .data (sweep_store.flag_slot)
);

bind hsm_matcher hsm_hold_chk #(
    .WIDTH(hsm_pkg::SLOT_W)
) u_hold_sweep_store_valid_set (
    .clk  (clk),
    .rst_n(rst_n),
    .valid(sweep_store.valid_set),
    .data (sweep_store.valid_set_slot)
);

bind hsm_matcher hsm_hold_chk #(
    .WIDTH(hsm_pkg::SLOT_W - hsm_lane_pkg::SCAN_BITS_W)
) u_hold_sweep_store_scan (
    .clk  (clk),
    .rst_n(rst_n),
    .valid(sweep_store.scan_read),
    .data (sweep_store.scan_row)
);

bind hsm_matcher hsm_hold_chk #(
    .WIDTH(hsm_pkg::SLOT_W + 4)
) u_hold_sweep_store_quad (
    .clk  (clk),
    .rst_n(rst_n),
    .valid(sweep_store.quad_read),
    .data ({sweep_store.quad_base, sweep_store.quad_mask})
);

bind hsm_matcher hsm_hold_chk #(
    .WIDTH(hsm_pkg::LOCAL_INSTR_W)
) u_hold_sweep_ladder_table (
    .clk  (clk),
    .rst_n(rst_n),
    .valid(sweep_ladder.table_read),
    .data (sweep_ladder.table_instr)
);

// Uncross book requests

bind hsm_matcher hsm_hold_chk #(
    .WIDTH(hsm_pkg::SLOT_W)
) u_hold_uncross_store_flag (
    .clk  (clk),
    .rst_n(rst_n),
    .valid(uncross_store.flag_read),
    .data (uncross_store.flag_slot)
);

bind hsm_matcher hsm_hold_chk #(
    .WIDTH(hsm_pkg::SLOT_W)
) u_hold_uncross_store_valid_set (
    .clk  (clk),
    .rst_n(rst_n),
    .valid(uncross_store.valid_set),
    .data (uncross_store.valid_set_slot)
);

bind hsm_matcher hsm_hold_chk #(
    .WIDTH(hsm_pkg::SLOT_W - hsm_lane_pkg::SCAN_BITS_W)
) u_hold_uncross_store_scan (
    .clk  (clk),
    .rst_n(rst_n),
    .valid(uncross_store.scan_read),
    .data (uncross_store.scan_row)
);

bind hsm_matcher hsm_hold_chk #(
    .WIDTH(hsm_pkg::SLOT_W + 4)
) u_hold_uncross_store_quad (
    .clk  (clk),
    .rst_n(rst_n),
    .valid(uncross_store.quad_read),
    .data ({uncross_store.quad_base, uncross_store.quad_mask})
);

bind hsm_matcher hsm_hold_chk #(
    .WIDTH(hsm_pkg::LOCAL_INSTR_W)
) u_hold_uncross_ladder_table (
    .clk  (clk),
    .rst_n(rst_n),
    .valid(uncross_ladder.table_read),
    .data (uncross_ladder.table_instr)
);

// ============================================================================
// Waived buses
// ============================================================================

// The buses below change while their valid is low and carry no valid-based
// checker, because a hold register on them would cost more than the toggles
// it saves. Each must still hold while its unit is idle, which the idle
// checkers at the end of this file check.

// Lane book requests
// Every request of the store and ladder ports of hsm_lane. Inside
// hsm_matcher, the own store write, valid_set, valid_clear and free
// requests and the own ladder read, write, row, bit and best requests, and
// the cancel store read, write, flag, valid_clear, free, scan and quad
// requests and cancel ladder read, row, bit and table requests. They are
// muxes of engine state selected by the owner flags. A hold of the lane
// ports alone needs about 490 flops a lane and a 2:1 mux on every field,
// and that mux would put the late request decisions back on the address
// paths that the book mux keeps free of them. Every RAM and flop array
// behind these buses loads only under its own enable, so the toggles end at
// its input pins.
// The sweep and uncross store read, write, valid_clear and free requests
// and their ladder read, write, quad, row, bit and best requests are of the
// same kind. Their fields follow the working registers of the engine (slot,
// level, record, side select) and the instrument of the command register.
// A hold costs 426 flops an engine, 852 a lane, each with the same mux on
// a late request decision.

// Lane book results
// read_record, quad_records, read_entry and quad_entries of hsm_lane,
// driven by RAM read ports. A hold costs about 1,100 flops a lane, and each
// engine takes a result only in the cycle after its own read. The result
// fields of the engine ports inside hsm_matcher are the same wires, fanned
// out by the book mux, and carry no checker of their own.

// Engine outputs
// cancel.evt (244 bits), cancel.trail (591), cancel.move_* (75) and the
// matcher event bus out_evt (244) into the lane event FIFO. Each is formed
// from engine state and default values, and its consumer (event hold
// register, trailing stage register, aggressor registers, FIFO storage)
// loads only with the valid. A hold copy costs about 1,150 flops a lane.
// sweep.evt and uncross.evt (244 bits each) are of the same kind. The
// matcher event mux takes them only with emit, and a hold copy costs 488
// flops a lane.
// The implied unit shows the head of its top queue on tops_evt (244 bits)
// and its fetch address (17 bits at full size) ahead of fetch_read, and its
// lookup and candidate results follow the lookup instrument and side. The
// command engine takes them only while the implied unit owns the ports or
// in the lookup cycles.

// Session request fan-out
// The request fields of the 16 ingress ports are wires of one register in
// hsm_csr_tables, checked above against the request of any port. The fields
// at one port change when another port is requested. A register per port
// costs 2,240 flops to save one change of 140 wires on 15 ports per
// register access of a session.

// Session table read entry
// The low CONFIG_W bits of session_table.rdata in hsm_ingress, the entry
// words of a session read. They are captured one cycle ahead of the flags
// and token state, because traffic reuses the session RAM right after the
// read, so they change one cycle before the ack. A hold needs a second
// 64-bit register in each of the 16 ports (1,024 flops) to save one change
// of 64 wires per register read of a session.

// Command views
// cancel.cmd and uncross.cmd are the matcher command register (247 bits),
// and the sweep aggressor fields are the matcher aggressor registers. They
// change once per command taken, whatever the engine. A copy per engine
// costs their full width for at most one change a command.
// The requests of the command engine to the implied unit (phase write,
// lookup and tops hand-off, 21 bits at full size) are of the same kind. The
// lookup follows the command register and the record of the cancel engine.

// ============================================================================
// Idle hold of the waived buses
// ============================================================================

// Lane idle terms
// A lane is idle when no command is offered or queued, the command engine,
// the sweep, cancel and uncross engines, the implied unit (relation writes
// included) and the trailing stage are idle, no table write is under way,
// and the book has no posted write, pending flag or bit change and no
// free-queue move left. The first state of every engine is its idle state.
`define HSM_LANE_IDLE                                                              \
  (!cmd.valid && !in_valid && !cmd.cfg_write && (u_matcher.u_command.state == '0)  \
   && !u_matcher.post_valid && !u_matcher.end_pending && !u_matcher.hold_valid     \
   && (u_matcher.u_sweep.state == '0) && (u_matcher.u_cancel.state == '0)          \
   && (u_matcher.u_uncross.state == hsm_uncross_pkg::S_IDLE)                       \
   && u_matcher.u_uncross.gather_idle && !u_matcher.u_uncross.search_busy          \
   && (u_store.g_banks[0].u_bank.count == '0) && (u_store.g_banks[1].u_bank.count == '0) \
   && (u_store.g_banks[2].u_bank.count == '0) && (u_store.g_banks[3].u_bank.count == '0) \
   && (u_ladder.g_banks[0].u_bank.count == '0) && (u_ladder.g_banks[1].u_bank.count == '0) \
   && (u_ladder.g_banks[2].u_bank.count == '0) && (u_ladder.g_banks[3].u_bank.count == '0) \
   && !u_store.pend_set && !u_store.pend_clear && !u_ladder.pend_valid             \
   && !u_store.u_free.refill && !u_store.u_free.refill_pending                     \
   && !u_store.u_free.spill && !u_store.u_free.transfer && implied_quiet)

// Every request field of a store or ladder port
`define HSM_STORE_REQUEST(port)                                                    \
  {port.read, port.read_slot, port.flag_read, port.flag_slot, port.write,          \
   port.write_slot, port.write_mask, port.write_record, port.valid_set,            \
   port.valid_set_slot, port.valid_clear, port.valid_clear_slot, port.alloc_take,  \
   port.free_push, port.free_entry, port.scan_read, port.scan_row, port.quad_read, \
   port.quad_base, port.quad_mask, port.transient_take}

`define HSM_STORE_REQUEST_W                                                        \
  (10 + 7 * hsm_pkg::SLOT_W + hsm_lane_pkg::REC_SLICES + $bits(hsm_lane_pkg::record_t) \
   + $bits(hsm_lane_pkg::free_entry_t) - hsm_lane_pkg::SCAN_BITS_W + 4)

`define HSM_LADDER_REQUEST(port)                                                   \
  {port.read, port.read_occupied, port.read_instr, port.read_side, port.read_level, \
   port.write, port.write_instr, port.write_side, port.write_level,                \
   port.write_entry, port.quad_read, port.quad_mask, port.quad_instr,              \
   port.quad_side, port.quad_level[0], port.quad_level[1], port.quad_level[2],     \
   port.quad_level[3], port.row_read, port.row_instr, port.row_side,               \
   port.row_level, port.bit_write, port.bit_value, port.bit_instr, port.bit_side,  \
   port.bit_level, port.best_instr, port.best_write, port.best_write_instr,        \
   port.best_write_side, port.best_write_value, port.table_read, port.table_instr}

`define HSM_LADDER_REQUEST_W                                                       \
  (15 + 8 * hsm_pkg::LOCAL_INSTR_W + 8 * hsm_pkg::LEVEL_W + 4                      \
   + $bits(hsm_lane_pkg::level_t) + $bits(hsm_lane_pkg::best_t))

// The lane clock stops while the lane is disabled, so the lane checkers run
// on the engine clock, to count and compare the cycles of a stopped lane too.
`define HSM_LANE_IDLE_CHK(name, width, bus)                                        \
  bind hsm_lane hsm_idle_chk #(                                                    \
      .WIDTH(width)                                                                \
  ) name (                                                                         \
      .clk  (hsm_top.clk),                                                         \
      .rst_n(rst_n),                                                               \
      .idle (`HSM_LANE_IDLE),                                                      \
      .data (bus)                                                                  \
  );

// Lane book requests and results
`HSM_LANE_IDLE_CHK(u_idle_store_request, `HSM_STORE_REQUEST_W, `HSM_STORE_REQUEST(store))
`HSM_LANE_IDLE_CHK(u_idle_ladder_request, `HSM_LADDER_REQUEST_W, `HSM_LADDER_REQUEST(ladder))
`HSM_LANE_IDLE_CHK(u_idle_own_store, `HSM_STORE_REQUEST_W, `HSM_STORE_REQUEST(u_matcher.own_store))
`HSM_LANE_IDLE_CHK(u_idle_own_ladder, `HSM_LADDER_REQUEST_W, `HSM_LADDER_REQUEST(u_matcher.own_ladder))
`HSM_LANE_IDLE_CHK(u_idle_cancel_store, `HSM_STORE_REQUEST_W, `HSM_STORE_REQUEST(u_matcher.cancel_store))
`HSM_LANE_IDLE_CHK(u_idle_cancel_ladder, `HSM_LADDER_REQUEST_W, `HSM_LADDER_REQUEST(u_matcher.cancel_ladder))
`HSM_LANE_IDLE_CHK(u_idle_sweep_store, `HSM_STORE_REQUEST_W, `HSM_STORE_REQUEST(u_matcher.sweep_store))
`HSM_LANE_IDLE_CHK(u_idle_sweep_ladder, `HSM_LADDER_REQUEST_W, `HSM_LADDER_REQUEST(u_matcher.sweep_ladder))
`HSM_LANE_IDLE_CHK(u_idle_uncross_store, `HSM_STORE_REQUEST_W, `HSM_STORE_REQUEST(u_matcher.uncross_store))
`HSM_LANE_IDLE_CHK(u_idle_uncross_ladder, `HSM_LADDER_REQUEST_W, `HSM_LADDER_REQUEST(u_matcher.uncross_ladder))

`HSM_LANE_IDLE_CHK(u_idle_store_result, 5 * $bits(hsm_lane_pkg::record_t),
                   ({store.read_record, store.quad_records[0], store.quad_records[1],
                     store.quad_records[2], store.quad_records[3]}))
`HSM_LANE_IDLE_CHK(u_idle_ladder_result, 5 * $bits(hsm_lane_pkg::level_t),
                   ({ladder.read_entry, ladder.quad_entries[0], ladder.quad_entries[1],
                     ladder.quad_entries[2], ladder.quad_entries[3]}))

// Engine outputs
`HSM_LANE_IDLE_CHK(u_idle_cancel_event, hsm_pkg::EVENT_W, u_matcher.cancel.evt)
`HSM_LANE_IDLE_CHK(u_idle_cancel_trail, $bits(hsm_lane_pkg::trail_t), u_matcher.cancel.trail)
`HSM_LANE_IDLE_CHK(u_idle_cancel_move,
                   hsm_pkg::SESSION_W + hsm_pkg::FIRM_W + 1 + hsm_pkg::QTY_W + hsm_pkg::LOCAL_INSTR_W + hsm_pkg::GEN_W,
                   ({u_matcher.cancel.move_session, u_matcher.cancel.move_firm,
                     u_matcher.cancel.move_side, u_matcher.cancel.move_display,
                     u_matcher.cancel.move_instr, u_matcher.cancel.move_gen}))
`HSM_LANE_IDLE_CHK(u_idle_out_event, hsm_pkg::EVENT_W, out_evt)
`HSM_LANE_IDLE_CHK(u_idle_sweep_event, hsm_pkg::EVENT_W, u_matcher.sweep.evt)
`HSM_LANE_IDLE_CHK(u_idle_uncross_event, hsm_pkg::EVENT_W, u_matcher.uncross.evt)
`HSM_LANE_IDLE_CHK(u_idle_implied_event, hsm_pkg::EVENT_W, implied.tops_evt)
`HSM_LANE_IDLE_CHK(u_idle_implied_fetch, hsm_pkg::LOCAL_INSTR_W + 1 + hsm_pkg::LEVEL_W,
                   ({implied.fetch_instr, implied.fetch_side, implied.fetch_level}))
`HSM_LANE_IDLE_CHK(u_idle_implied_result,
                   hsm_pkg::MAX_LANE_INSTR + 3 + 2 * hsm_pkg::LEVEL_W
                   + 2 * $bits(hsm_lane_pkg::implied_source_t),
                   ({implied.related, implied.look_valid, implied.look_level, implied.cand_valid,
                     implied.cand_level, implied.cand_source[0], implied.cand_source[1],
                     implied.dirty}))

// Command views
`HSM_LANE_IDLE_CHK(u_idle_cancel_command, hsm_pkg::LANE_CMD_W, u_matcher.cancel.cmd)
`HSM_LANE_IDLE_CHK(u_idle_uncross_command, hsm_pkg::LANE_CMD_W, u_matcher.uncross.cmd)
`HSM_LANE_IDLE_CHK(u_idle_implied_request, 2 * hsm_pkg::LOCAL_INSTR_W + 5,
                   ({implied.phase_write, implied.phase_instr, implied.phase_open,
                     implied.look_instr, implied.look_side, implied.tops_start,
                     implied.tops_owns}))
`HSM_LANE_IDLE_CHK(u_idle_sweep_aggressor,
                   1 + hsm_pkg::LOCAL_INSTR_W + 1 + 2 * hsm_pkg::LEVEL_W + hsm_pkg::QTY_W + 2
                   + hsm_pkg::FIRM_W + hsm_pkg::SESSION_W + $bits(hsm_pkg::order_id_t)
                   + hsm_pkg::CLIENT_ID_W + hsm_pkg::INSTR_W + hsm_pkg::PRICE_W,
                   ({u_matcher.sweep.fok, u_matcher.sweep.instr, u_matcher.sweep.side,
                     u_matcher.sweep.limit, u_matcher.sweep.first_level, u_matcher.sweep.quantity,
                     u_matcher.sweep.stp, u_matcher.sweep.firm, u_matcher.sweep.session,
                     u_matcher.sweep.order_id, u_matcher.sweep.client_id,
                     u_matcher.sweep.instrument, u_matcher.sweep.base}))

// Session read entry
// A port's session window is idle while no request waits and no access is
// under way.
bind hsm_ingress hsm_idle_chk #(
    .WIDTH(CONFIG_W)
) u_idle_session_entry (
    .clk  (clk),
    .rst_n(rst_n),
    .idle (!session_table.req && !csr_busy),
    .data (session_table.rdata[CONFIG_W-1:0])
);

// Session request fan-out
// One register drives every port, so the window is idle only while no
// port has a request.
`define HSM_SESSION_VIEW_IDLE_CHK(port)                                            \
  bind hsm_csr_tables hsm_idle_chk #(                                              \
      .WIDTH(1 + hsm_pkg::LOCAL_SESSION_W + SESS_TABLE_W)                          \
  ) u_idle_session_request_``port (                                                \
      .clk  (clk),                                                                 \
      .rst_n(rst_n),                                                               \
      .idle (!sess_req_q),                                                         \
      .data ({session_tables[port].write, session_tables[port].addr,               \
              session_tables[port].wdata})                                         \
  );

`HSM_SESSION_VIEW_IDLE_CHK(0)
`HSM_SESSION_VIEW_IDLE_CHK(1)
`HSM_SESSION_VIEW_IDLE_CHK(2)
`HSM_SESSION_VIEW_IDLE_CHK(3)
`HSM_SESSION_VIEW_IDLE_CHK(4)
`HSM_SESSION_VIEW_IDLE_CHK(5)
`HSM_SESSION_VIEW_IDLE_CHK(6)
`HSM_SESSION_VIEW_IDLE_CHK(7)
`HSM_SESSION_VIEW_IDLE_CHK(8)
`HSM_SESSION_VIEW_IDLE_CHK(9)
`HSM_SESSION_VIEW_IDLE_CHK(10)
`HSM_SESSION_VIEW_IDLE_CHK(11)
`HSM_SESSION_VIEW_IDLE_CHK(12)
`HSM_SESSION_VIEW_IDLE_CHK(13)
`HSM_SESSION_VIEW_IDLE_CHK(14)
`HSM_SESSION_VIEW_IDLE_CHK(15)

`undef HSM_LANE_IDLE
`undef HSM_STORE_REQUEST
`undef HSM_STORE_REQUEST_W
`undef HSM_LADDER_REQUEST
`undef HSM_LADDER_REQUEST_W
`undef HSM_LANE_IDLE_CHK
`undef HSM_SESSION_VIEW_IDLE_CHK
