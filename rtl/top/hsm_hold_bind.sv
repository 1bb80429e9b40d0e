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

// Register settings with a load strobe

bind hsm_top hsm_hold_chk #(
    .WIDTH(hsm_pkg::SEQ_W)
) u_hold_seq_base (
    .clk  (clk),
    .rst_n(rst_n),
    .valid(cfg.seq_base_load),
    .data (cfg.seq_base)
);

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

bind hsm_lane hsm_hold_chk #(
    .WIDTH(hsm_pkg::LANE_CMD_W)
) u_hold_cmd (
    .clk  (clk),
    .rst_n(rst_n),
    .valid(cmd.valid),
    .data (cmd.cmd)
);

bind hsm_lane hsm_hold_chk #(
    .WIDTH(hsm_pkg::LOCAL_INSTR_W + hsm_pkg::INSTR_W + hsm_pkg::PRICE_W)
) u_hold_cfg (
    .clk  (clk),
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

// The buses below change while their valid is low and carry no checker,
// because a hold register on them would cost more than the toggles it saves.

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
