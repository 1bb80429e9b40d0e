// ============================================================================
// hsm_cancel.sv : cancel, replace and mass-cancel engine of a lane
// ============================================================================

module hsm_cancel
  import hsm_pkg::*;
  import hsm_lane_pkg::*;
#(
    parameter int LANE       = 0,
    parameter int LANE_SLOTS = 4096
) (
    input logic                 clk,
    input logic                 rst_n,
          hsm_cancel_if.engine  port,
          hsm_store_if.matcher  store,
          hsm_ladder_if.matcher ladder
);

  // ==========================================================================
  // States
  // ==========================================================================

  typedef enum logic [3:0] {
    S_IDLE,
    S_ORDER_READ,
    S_ORDER_DATA,
    S_ORDER_CHECK,
    S_UNLINK_DATA,
    S_KEEP_DATA,
    S_MASS_START,
    S_MASS_LOAD,
    S_MASS_BITS,
    S_MASS_QUAD,
    S_MASS_PICK
  } state_e;

  localparam logic [LANE_W-1:0] LANE_ID = LANE_W'(LANE);
  localparam int SCAN_INDEX_W = SLOT_W - SCAN_BITS_W;
  localparam int SCAN_ROWS = (LANE_SLOTS + SCAN_ROW_W - 1) / SCAN_ROW_W;

  state_e state, state_n, state_next;

  // ==========================================================================
  // Registers
  // ==========================================================================

  order_id_t target, target_n;
  record_t rec, rec_n;
  logic slot_valid, slot_valid_n;
  logic bad_id, bad_id_n;
  logic find_best, find_best_n;
  logic cross_buy, cross_buy_n;
  logic cross_sell, cross_sell_n;
  logic implied_buy;

  // The check cycle takes the order checks from flops set in the capture
  // cycle, so the level read of an unlink or a kept replace is decided
  // from a few flops and not from the record compares
  logic check_stale;
  logic check_not_owner;
  logic check_mismatch;
  logic check_keep;
  logic check_alone;
  logic [SCAN_ROW_W-1:0] scan_word, scan_word_n;
  logic [SCAN_INDEX_W-1:0] scan_row, scan_row_n;
  logic [3:0] quad_mask, quad_mask_n;
  logic [3:0] quad_match, quad_match_n;
  logic [SLOT_W-3:0] quad_index, quad_index_n;

  // ==========================================================================
  // Helpers
  // ==========================================================================

  lane_cmd_t cmd;
  record_t rd;
  level_t lv;
  logic mass;
  logic removes;
  logic unlink;
  logic scan_step;
  logic scan_keep;
  logic rec_head;
  logic rec_tail;
  logic rec_alone;
  logic [QTY_W-1:0] kept_visible;
  logic [REASON_W-1:0] cancel_reason;
  logic [SCAN_BITS_W-3:0] scan_quad;
  logic [1:0] quad_bank;
  best_t own_best;
  best_t opp_best;

  assign cmd = port.cmd;
  assign rd = store.read_record;
  assign lv = ladder.read_entry;
  assign mass = cmd.op == CMD_MASS_CANCEL;
  assign removes = (cmd.op != CMD_REPLACE) || (cmd.quantity == '0);
  assign rec_head = rec.prev == target.slot;
  assign rec_tail = rec.next == target.slot;
  assign rec_alone = rec_head && rec_tail;
  assign kept_visible = min_qty(rec.visible, cmd.quantity);

  // Level deltas as 17-bit differences, sign-extended in the trailing
  // request. A kept replace takes the compare of its shown part from a flop
  // set in the check cycle, so each delta is one subtraction.
  logic [QTY_W:0] removed_hidden;
  logic [QTY_W:0] trim_visible;
  logic [QTY_W:0] trim_hidden;
  logic           trim;

  assign removed_hidden = {1'b0, rec.visible} - {1'b0, rec.open};
  assign trim_visible   = {1'b0, cmd.quantity} - {1'b0, rec.visible};
  assign trim_hidden    = {1'b0, cmd.quantity} - {1'b0, rec.open};

  always_ff @(posedge clk) begin
    if (state == S_ORDER_CHECK) begin
      trim <= cmd.quantity < rec.visible;
    end
  end
  assign cancel_reason = !mass ? CXL_REQUESTED : cmd.kill ? CXL_KILL : CXL_MASS;
  assign own_best = (rec.side == SIDE_BUY) ? ladder.best_buy : ladder.best_sell;
  assign opp_best = (rec.side == SIDE_BUY) ? ladder.best_sell : ladder.best_buy;

  function automatic logic owner_match(logic [SESSION_W-1:0] session, logic [FIRM_W-1:0] firm);
    return (cmd.kill || (cmd.mass_scope == SCOPE_SESSION)) ? (session == cmd.mass_target) :
        (firm == cmd.mass_target);
  endfunction

  // First aligned quad of the row that holds an order
  logic [SCAN_ROW_W/4-1:0] quad_busy;
  logic quad_any;

  for (genvar q = 0; q < SCAN_ROW_W / 4; q++) begin : g_quads
    assign quad_busy[q] = scan_word[4*q+:4] != 4'b0000;
  end

  hsm_lane_find #(
      .WIDTH  (SCAN_ROW_W / 4),
      .HIGHEST(1'b0)
  ) u_quad_find (
      .bits (quad_busy),
      .found(quad_any),
      .index(scan_quad)
  );

  always_comb begin
    quad_bank = 2'd0;
    for (int b = 3; b >= 0; b--) begin
      if (quad_match[b]) begin
        quad_bank = 2'(b);
      end
    end
  end

  assign port.quiet = state inside {S_IDLE, S_ORDER_READ, S_MASS_START, S_MASS_LOAD, S_MASS_BITS,
                                    S_MASS_QUAD, S_MASS_PICK};

  // ==========================================================================
  // Engine
  // ==========================================================================

  always_comb begin
    state_n                 = state;
    target_n                = target;
    rec_n                   = rec;
    slot_valid_n            = slot_valid;
    bad_id_n                = bad_id;
    find_best_n             = find_best;
    cross_buy_n             = cross_buy;
    cross_sell_n            = cross_sell;
    scan_word_n             = scan_word;
    scan_row_n              = scan_row;
    quad_mask_n             = quad_mask;
    quad_match_n            = quad_match;
    quad_index_n            = quad_index;
    unlink                  = 1'b0;
    scan_step               = 1'b0;
    scan_keep               = 1'b0;

    port.done               = 1'b0;
    port.finish             = 1'b0;
    port.emit               = 1'b0;
    port.evt                = '0;
    port.trail_valid        = 1'b0;
    port.trail              = '0;
    port.move               = 1'b0;
    port.move_session       = rec.session;
    port.move_firm          = rec.firm;
    port.move_side          = rec.side;
    port.move_display       = rec.display;
    port.move_instr         = rec.instr;
    port.move_gen           = rec.gen;
    port.move_best_own      = find_best ? '{ladder.row_found, ladder.row_found_level} : own_best;
    port.move_best_opp      = opp_best;
    port.look_side          = rec.side;

    store.read              = 1'b0;
    store.read_slot         = target.slot;
    store.flag_read         = 1'b0;
    store.flag_slot         = target.slot;
    store.write             = 1'b0;
    store.write_slot        = target.slot;
    store.write_mask        = SLICE_ALL;
    store.write_record      = rec;
    store.valid_set         = 1'b0;
    store.valid_set_slot    = target.slot;
    store.valid_clear       = 1'b0;
    store.valid_clear_slot  = target.slot;
    store.alloc_take        = 1'b0;
    store.free_push         = 1'b0;
    store.free_entry        = '{slot: target.slot, gen: rec.gen + 1'b1};
    store.transient_take    = 1'b0;
    store.scan_read         = 1'b0;
    store.scan_row          = scan_row;
    store.quad_read         = 1'b0;
    store.quad_base         = '0;
    store.quad_mask         = '0;

    ladder.read             = 1'b0;
    ladder.read_occupied    = 1'b0;
    ladder.read_instr       = rec.instr;
    ladder.read_side        = rec.side;
    ladder.read_level       = rec.level;
    ladder.write            = 1'b0;
    ladder.write_instr      = rec.instr;
    ladder.write_side       = rec.side;
    ladder.write_level      = rec.level;
    ladder.write_entry      = '0;
    ladder.quad_read        = 1'b0;
    ladder.quad_mask        = '0;
    ladder.quad_instr       = rec.instr;
    ladder.quad_side        = rec.side;
    ladder.quad_level       = '{default: '0};
    ladder.row_read         = 1'b0;
    ladder.row_instr        = rec.instr;
    ladder.row_side         = rec.side;
    ladder.row_level        = rec.level;
    ladder.bit_write        = 1'b0;
    ladder.bit_value        = 1'b0;
    ladder.bit_instr        = rec.instr;
    ladder.bit_side         = rec.side;
    ladder.bit_level        = rec.level;
    ladder.best_instr       = rec.instr;
    ladder.best_write       = 1'b0;
    ladder.best_write_instr = rec.instr;
    ladder.best_write_side  = rec.side;
    ladder.best_write_value = '0;
    ladder.table_read       = 1'b0;
    ladder.table_instr      = rec.instr;

    case (state)

      // ----------------------------------------------------------------------
      // Order lookup and checks
      // ----------------------------------------------------------------------

      // The implied lookup of a replace asks for the buy side here and for
      // the sell side in the next cycle, because the side of the order is
      // known only from its record
      S_ORDER_READ: begin
        port.look_side = SIDE_BUY;
        target_n = cmd.order_id;
        bad_id_n = cmd.order_id.transient || (32'(cmd.order_id.slot) >= LANE_SLOTS);
        if (!bad_id_n) begin
          store.read      = 1'b1;
          store.read_slot = cmd.order_id.slot;
          store.flag_read = 1'b1;
          store.flag_slot = cmd.order_id.slot;
        end
        state_n = S_ORDER_DATA;
      end

      // The crossing test of a replace uses the command's instrument, which
      // must equal the order's, so it runs here beside the record read.
      S_ORDER_DATA: begin
        rec_n = rd;
        slot_valid_n = store.read_valid && !bad_id;
        ladder.best_instr = cmd.local_instr;
        port.look_side = SIDE_SELL;
        cross_buy_n = implied_buy ||
            (ladder.best_sell.valid && reaches(SIDE_BUY, cmd.level, ladder.best_sell.level));
        cross_sell_n = (port.look_valid && reaches(SIDE_SELL, cmd.level, port.look_level)) ||
            (ladder.best_buy.valid && reaches(SIDE_SELL, cmd.level, ladder.best_buy.level));
        if (mass) begin
          target_n.gen = rd.gen;
        end
        state_n = S_ORDER_CHECK;
      end

      S_ORDER_CHECK: begin
        if (port.go) begin
          if (mass) begin
            unlink = 1'b1;
          end else if (check_stale) begin
            port.emit   = 1'b1;
            port.evt    = reject_event(cmd, RSN_UNKNOWN_ORDER);
            port.finish = 1'b1;
          end else if (check_not_owner) begin
            port.emit   = 1'b1;
            port.evt    = reject_event(cmd, RSN_NOT_OWNER);
            port.finish = 1'b1;
          end else if (check_mismatch) begin
            port.emit   = 1'b1;
            port.evt    = reject_event(cmd, RSN_INSTRUMENT_MISMATCH);
            port.finish = 1'b1;
          end else if (!removes && cmd.post_only && cmd.match &&
                       ((rec.side == SIDE_BUY) ? cross_buy : cross_sell)) begin
            port.emit   = 1'b1;
            port.evt    = reject_event(cmd, RSN_POST_ONLY);
            port.finish = 1'b1;
          end else if (check_keep) begin
            // Lower quantity at the same price keeps the place
            store.write = 1'b1;
            store.write_mask = SLICE_QTY;
            store.write_record.open = cmd.quantity;
            store.write_record.visible = kept_visible;
            ladder.read = 1'b1;
            port.emit = 1'b1;
            port.evt = order_event(
              EVT_REPLACED,
              RSN_NONE,
              rec.side,
              cmd.instrument,
              rec.session,
              target,
              cmd.quantity,
              cmd.client_id
            );
            state_n = S_KEEP_DATA;
          end else begin
            unlink = 1'b1;
          end
          port.done = port.finish;
        end
        if (unlink) begin
          // Unlink, for a cancel and for a replace that moves
          if (!check_alone) begin
            ladder.read = 1'b1;
          end
          if (rec_head && !rec_tail) begin
            store.write             = 1'b1;
            store.write_slot        = rec.next;
            store.write_mask        = SLICE_PREV;
            store.write_record      = '0;
            store.write_record.prev = rec.next;
          end else if (!rec_head) begin
            store.write             = 1'b1;
            store.write_slot        = rec.prev;
            store.write_mask        = SLICE_NEXT;
            store.write_record.next = rec_tail ? rec.prev : rec.next;
          end
          find_best_n = 1'b0;
          // The row is read for every order alone at its level, so the
          // enable of the row registers does not wait for the best-price
          // compare. Only a best level uses the result.
          if (rec_alone) begin
            ladder.bit_write = 1'b1;
            ladder.row_read  = 1'b1;
            if (own_best.valid && (own_best.level == rec.level)) begin
              find_best_n = 1'b1;
            end
          end
          if (removes) begin
            ladder.table_read = 1'b1;
            store.valid_clear = 1'b1;
            store.free_push   = 1'b1;
          end else begin
            port.emit = 1'b1;
            port.evt = order_event(
              EVT_REPLACED,
              RSN_NONE,
              rec.side,
              cmd.instrument,
              rec.session,
              target,
              cmd.quantity,
              cmd.client_id
            );
          end
          state_n = S_UNLINK_DATA;
        end
      end

      // ----------------------------------------------------------------------
      // Level update
      // ----------------------------------------------------------------------

      S_UNLINK_DATA: begin
        if (!(rec_head || rec_tail)) begin
          store.write             = 1'b1;
          store.write_slot        = rec.next;
          store.write_mask        = SLICE_PREV;
          store.write_record      = '0;
          store.write_record.prev = rec.prev;
        end
        port.trail_valid         = 1'b1;
        port.trail.level_write   = !rec_alone;
        port.trail.level_instr   = rec.instr;
        port.trail.level_side    = rec.side;
        port.trail.level_index   = rec.level;
        port.trail.level.head    = rec_head ? rec.next : lv.head;
        port.trail.level.tail    = rec_tail ? rec.prev : lv.tail;
        port.trail.level.visible = lv.visible;
        port.trail.level.hidden  = lv.hidden;
        port.trail.visible_delta = '0 - TOTAL_W'(rec.visible);
        port.trail.hidden_delta  = TOTAL_W'($signed(removed_hidden));
        port.trail.sum_event     = !rec_alone;
        port.trail.best_write    = find_best;
        port.trail.best_instr    = rec.instr;
        port.trail.best_side     = rec.side;
        port.trail.best          = '{ladder.row_found, ladder.row_found_level};
        port.trail.emit          = 1'b1;
        if (removes) begin
          port.emit = 1'b1;
          port.evt = order_event(
            EVT_CANCELLED,
            cancel_reason,
            rec.side,
            ladder.table_entry.instrument,
            rec.session,
            target,
            rec.open,
            mass ? '0 : cmd.client_id
          );
          port.trail.evt =
              level_event(rec.side, ladder.table_entry.instrument, ladder.table_entry.base, '0);
          if (mass) begin
            state_n = S_MASS_PICK;
          end else begin
            port.trail.end_cmd = 1'b1;
            port.trail.last    = cmd.last;
            port.done          = 1'b1;
            state_n            = S_IDLE;
          end
        end else begin
          // The own row is read at the new level for the add that follows
          port.trail.evt = level_event(rec.side, cmd.instrument, cmd.base, '0);
          ladder.row_read = 1'b1;
          ladder.row_level = cmd.level;
          port.move = 1'b1;
          port.done = 1'b1;
          state_n = S_IDLE;
        end
      end

      S_KEEP_DATA: begin
        port.trail_valid = 1'b1;
        port.trail.level_write = 1'b1;
        port.trail.level_instr = rec.instr;
        port.trail.level_side = rec.side;
        port.trail.level_index = rec.level;
        port.trail.level.head = lv.head;
        port.trail.level.tail = lv.tail;
        port.trail.level.visible = lv.visible;
        port.trail.level.hidden = lv.hidden;
        port.trail.visible_delta = trim ? TOTAL_W'($signed(trim_visible)) : '0;
        port.trail.hidden_delta = TOTAL_W'($signed(trim ? removed_hidden : trim_hidden));
        port.trail.sum_event = 1'b1;
        port.trail.emit = 1'b1;
        port.trail.evt = level_event(rec.side, cmd.instrument, cmd.base, '0);
        port.trail.end_cmd = 1'b1;
        port.trail.last = cmd.last;
        port.done = 1'b1;
        state_n = S_IDLE;
      end

      // ----------------------------------------------------------------------
      // Mass-cancel scan in slot order
      // ----------------------------------------------------------------------

      S_MASS_START: begin
        store.scan_read = 1'b1;
        store.scan_row  = '0;
        scan_row_n      = '0;
        state_n         = S_MASS_LOAD;
      end

      S_MASS_LOAD: begin
        scan_word_n = store.scan_bits;
        state_n     = S_MASS_BITS;
      end

      // One aligned quad of slots, one in each bank, is read per cycle
      S_MASS_BITS: begin
        scan_step = 1'b1;
      end

      S_MASS_QUAD: begin
        for (int b = 0; b < 4; b++) begin
          quad_match_n[b] = quad_mask[b] &&
              owner_match(store.quad_records[b].session, store.quad_records[b].firm);
        end
        // The next quad is read whatever this one holds, so the read enable
        // never waits for the owner compare. A match keeps the scan where
        // it is and that read is dropped.
        scan_step = 1'b1;
        scan_keep = quad_match_n != '0;
      end

      // Matches of a quad are cancelled in slot order, each read again
      // because the cancel before it may have moved its links
      S_MASS_PICK: begin
        if (quad_match == '0) begin
          scan_step = 1'b1;
        end else begin
          bad_id_n                = 1'b0;
          store.read              = 1'b1;
          store.read_slot         = {quad_index, quad_bank};
          quad_match_n[quad_bank] = 1'b0;
          target_n                = '0;
          target_n.lane           = LANE_ID;
          target_n.slot           = {quad_index, quad_bank};
          state_n                 = S_ORDER_DATA;
        end
      end

      default: begin
      end
    endcase

    // Next quad that holds an order, or the next row
    if (scan_step) begin
      if (!quad_any) begin
        if (scan_row == SCAN_INDEX_W'(SCAN_ROWS - 1)) begin
          if (!port.post_valid && !scan_keep && (state != S_MASS_QUAD)) begin
            port.finish = 1'b1;
            port.done   = 1'b1;
            state_n     = S_IDLE;
          end else if (!scan_keep) begin
            state_n = S_MASS_BITS;
          end
        end else begin
          store.scan_read = 1'b1;
          store.scan_row  = scan_row + 1'b1;
          if (!scan_keep) begin
            scan_row_n = scan_row + 1'b1;
            state_n    = S_MASS_LOAD;
          end
        end
      end else begin
        store.quad_read = 1'b1;
        store.quad_base = {scan_row, scan_quad, 2'b00};
        store.quad_mask = scan_word[{scan_quad, 2'b00}+:4];
        if (!scan_keep) begin
          quad_mask_n                        = scan_word[{scan_quad, 2'b00}+:4];
          quad_index_n                       = {scan_row, scan_quad};
          scan_word_n[{scan_quad, 2'b00}+:4] = 4'b0000;
          state_n                            = S_MASS_QUAD;
        end
      end
      if (scan_keep) begin
        state_n = S_MASS_PICK;
      end
    end

    if (port.finish) begin
      state_n = S_IDLE;
    end
  end

  // A start comes when the engine is idle or done, and is taken apart from
  // the engine logic, which never depends on it
  always_comb begin
    state_next = state_n;
    if (port.start_order) begin
      state_next = S_ORDER_READ;
    end else if (port.start_mass) begin
      state_next = S_MASS_START;
    end
  end

  // ==========================================================================
  // Registers
  // ==========================================================================

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      state <= S_IDLE;
    end else if (state != state_next) begin
      state <= state_next;
    end
  end

  // Load enables, one for each group the engine writes together
  logic target_load;
  logic rec_load;
  logic scan_load;

  assign target_load = (state == S_ORDER_READ) || ((state == S_ORDER_DATA) && mass) ||
      ((state == S_MASS_PICK) && (quad_match != '0));
  assign rec_load = state == S_ORDER_DATA;
  assign scan_load = (state == S_MASS_LOAD) || (scan_step && quad_any && !scan_keep);

  always_ff @(posedge clk) begin
    if (target_load) begin
      target <= target_n;
      bad_id <= bad_id_n;
    end
  end

  always_ff @(posedge clk) begin
    if (state == S_ORDER_READ) begin
      implied_buy <= port.look_valid && reaches(SIDE_BUY, cmd.level, port.look_level);
    end
  end

  always_ff @(posedge clk) begin
    if (rec_load) begin
      rec        <= rec_n;
      slot_valid <= slot_valid_n;
      cross_buy  <= cross_buy_n;
      cross_sell <= cross_sell_n;
    end
  end

  // Order checks, compared beside the record capture
  always_ff @(posedge clk) begin
    if (rec_load) begin
      check_stale     <= !slot_valid_n || (rd.gen != target.gen);
      check_not_owner <= (rd.session != cmd.session) && !(cmd.priv_firm && (cmd.firm == rd.firm));
      check_mismatch  <= (cmd.op == CMD_REPLACE) && (rd.instr != cmd.local_instr);
      check_keep      <= !removes && (cmd.level == rd.level) && (cmd.quantity < rd.open);
      check_alone     <= (rd.prev == target.slot) && (rd.next == target.slot);
    end
  end

  always_ff @(posedge clk) begin
    if (scan_load) begin
      scan_word  <= scan_word_n;
      quad_mask  <= quad_mask_n;
      quad_index <= quad_index_n;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      find_best  <= 1'b0;
      scan_row   <= '0;
      quad_match <= '0;
    end else begin
      if (find_best != find_best_n) begin
        find_best <= find_best_n;
      end
      if (scan_row != scan_row_n) begin
        scan_row <= scan_row_n;
      end
      if (quad_match != quad_match_n) begin
        quad_match <= quad_match_n;
      end
    end
  end

endmodule
