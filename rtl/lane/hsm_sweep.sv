// ============================================================================
// hsm_sweep.sv : price-time sweep of the opposite book side
// ============================================================================

// Started by the matcher with the first opposite level already read, or with
// fok set to run the FOK pre-check first. arm marks the cycles in which a
// start may come. done holds for one cycle in
// S_DONE, where the sweep drives no request.
module hsm_sweep
  import hsm_pkg::*;
  import hsm_lane_pkg::*;
#(
    parameter int LANE = 0
) (
    input logic                 clk,
    input logic                 rst_n,
    input logic                 go,
          hsm_sweep_if.sweep    sweep,
          hsm_store_if.matcher  store,
          hsm_ladder_if.matcher ladder
);

  // ==========================================================================
  // States
  // ==========================================================================

  typedef enum logic [4:0] {
    S_IDLE,
    S_LEVEL_DATA,
    S_RECORD,
    S_FILL,
    S_REFRESH_TAIL,
    S_REFRESH_NEXT,
    S_SETTLE,
    S_LEVEL_END,
    S_FOK_ROW,
    S_FOK_RANGE,
    S_FOK_SCAN,
    S_FOK_LEVEL,
    S_FOK_LEVEL_DATA,
    S_FOK_RECORD,
    S_FOK_WALK,
    S_FOK_CHECK,
    S_FOK_FIND,
    S_FOK_RESULT,
    S_FOK_PASS,
    S_DONE
  } state_e;

  localparam logic [LANE_W-1:0] LANE_ID = LANE_W'(LANE);

  state_e state, state_n;

  // ==========================================================================
  // Registers
  // ==========================================================================

  logic [QTY_W-1:0] remaining, remaining_n;
  logic stop, stop_n;
  logic refused, refused_n;
  logic [LEVEL_W-1:0] cur_level, cur_level_n;
  logic [PRICE_W-1:0] cur_price;
  level_t level, level_n;
  logic level_changed, level_changed_n;
  logic level_empty, level_empty_n;
  record_t rec, rec_n;
  logic rec_whole, rec_whole_n;
  logic rec_same_firm, rec_same_firm_n;
  logic rec_tail, rec_tail_n;
  logic rec_take_all, rec_take_all_n;
  logic rec_last_fill, rec_last_fill_n;
  logic [QTY_W-1:0] rec_hidden, rec_hidden_n;
  logic [QTY_W-1:0] rec_refresh;
  logic [QTY_W-1:0] refresh_add, refresh_add_n;
  logic refresh_due;
  logic [SLOT_W-1:0] cur_slot, cur_slot_n;
  logic next_found, next_found_n;
  logic next_reach, next_reach_n;
  logic [LEVEL_W-1:0] next_level, next_level_n;
  logic [SLOT_W-1:0] refresh_tail, refresh_tail_n;
  logic [SLOT_W-1:0] refresh_next, refresh_next_n;

  // ==========================================================================
  // Helpers
  // ==========================================================================

  logic opp_side;
  logic same_firm;
  logic take_all;
  logic last_fill;
  logic [QTY_W-1:0] fill_qty;
  logic [TOTAL_W-1:0] visible_less_order;
  logic [TOTAL_W-1:0] visible_less_rest;
  logic [QTY_W-1:0] fill_open;
  order_id_t resting_id;
  record_t rd;
  level_t lv;



  assign opp_side = !sweep.side;
  assign rd = store.read_record;
  assign lv = ladder.read_entry;

  // The book mux takes the head slot straight from the level data, so the
  // late RAM word meets only its last mux
  assign sweep.head_read = state inside {S_LEVEL_DATA, S_FOK_LEVEL_DATA};
  assign same_firm = (sweep.stp != STP_NONE) && rec_same_firm;
  // Decisions on a fill take one compare each, the subtractions run beside them
  assign take_all = rec_take_all;
  assign last_fill = rec_last_fill;
  assign fill_qty = take_all ? rec.visible : remaining;

  // The next shown part of an iceberg comes from the held record, a cycle
  // after the RAM word
  assign rec_refresh = min_qty(rec.display, rec_hidden);
  assign visible_less_order = level.visible - TOTAL_W'(rec.visible);
  assign visible_less_rest = level.visible - TOTAL_W'(remaining);
  assign fill_open = take_all ? rec_hidden : rec.open - remaining;
  assign resting_id = '{transient: 1'b0, lane: LANE_ID, slot: cur_slot, gen: rec.gen};

  // FOK pre-check
  logic start_load;
  logic [3:0] pick_valid;
  logic [LEVEL_W-1:0] pick_level[4];
  logic fok_scan_step;
  logic fok_level_end;
  logic fok_stage_empty;
  logic fok_covered;
  logic fok_cover_met;
  logic fok_sum_met;
  logic fok_same_firm;

  hsm_sweep_fok u_fok (
      .clk         (clk),
      .rst_n       (rst_n),
      .start_load  (start_load),
      .idle        (state == S_IDLE),
      .row_read    (state == S_FOK_ROW),
      .range_load  (state == S_FOK_RANGE),
      .scan        (state == S_FOK_SCAN),
      .scan_step   (fok_scan_step),
      .level_start (state == S_FOK_LEVEL),
      .walk        (state == S_FOK_WALK),
      .check       (state == S_FOK_CHECK),
      .level_end   (fok_level_end),
      .side        (sweep.side),
      .first_level (sweep.first_level),
      .limit       (sweep.limit),
      .row_bits    (ladder.row_bits),
      .quad_entries(ladder.quad_entries),
      .stp         (sweep.stp),
      .firm        (sweep.firm),
      .rec_firm    (rec.firm),
      .rec_open    (rec.open),
      .rec_visible (rec.visible),
      .remaining   (remaining),
      .pick_valid  (pick_valid),
      .pick_level  (pick_level),
      .stage_empty (fok_stage_empty),
      .covered     (fok_covered),
      .cover_met   (fok_cover_met),
      .sum_met     (fok_sum_met),
      .same_firm   (fok_same_firm)
  );

  // Result, shown live in S_DONE and held after it, because the working
  // registers reload while the sweep waits for a start
  logic [QTY_W-1:0] result_remaining;
  logic             result_stopped;
  logic             result_refused;

  assign sweep.done = state == S_DONE;
  assign sweep.remaining = sweep.done ? remaining : result_remaining;
  assign sweep.stopped = sweep.done ? stop : result_stopped;
  assign sweep.refused = sweep.done ? refused : result_refused;


  // ==========================================================================
  // Sweep engine
  // ==========================================================================

  always_comb begin
    state_n                 = state;
    remaining_n             = remaining;
    stop_n                  = stop;
    refused_n               = refused;
    cur_level_n             = cur_level;
    level_n                 = level;
    level_changed_n         = level_changed;
    level_empty_n           = level_empty;
    rec_n                   = rec;
    rec_whole_n             = rec_whole;
    rec_same_firm_n         = rec_same_firm;
    rec_tail_n              = rec_tail;
    rec_take_all_n          = rec_take_all;
    rec_last_fill_n         = rec_last_fill;
    rec_hidden_n            = rec_hidden;
    refresh_add_n           = refresh_add;
    cur_slot_n              = cur_slot;
    refresh_tail_n          = refresh_tail;
    next_found_n            = next_found;
    next_reach_n            = next_reach;
    next_level_n            = next_level;
    refresh_next_n          = refresh_next;
    fok_scan_step           = 1'b0;
    fok_level_end           = 1'b0;

    sweep.emit              = 1'b0;
    sweep.evt               = '0;

    store.read              = 1'b0;
    store.read_slot         = cur_slot;
    store.flag_read         = 1'b0;
    store.flag_slot         = cur_slot;
    store.write             = 1'b0;
    store.write_slot        = cur_slot;
    store.write_mask        = SLICE_ALL;
    store.write_record      = rec;
    store.valid_set         = 1'b0;
    store.valid_set_slot    = cur_slot;
    store.valid_clear       = 1'b0;
    store.valid_clear_slot  = cur_slot;
    store.alloc_take        = 1'b0;
    store.free_push         = 1'b0;
    store.free_entry        = '{slot: cur_slot, gen: rec.gen + 1'b1};
    store.transient_take    = 1'b0;
    store.scan_read         = 1'b0;
    store.scan_row          = '0;

    ladder.read             = 1'b0;
    ladder.read_occupied    = 1'b0;
    ladder.read_instr       = sweep.instr;
    ladder.read_side        = opp_side;
    ladder.read_level       = cur_level;
    ladder.write            = 1'b0;
    ladder.write_instr      = sweep.instr;
    ladder.write_side       = opp_side;
    ladder.write_level      = cur_level;
    ladder.write_entry      = level;
    ladder.quad_read        = 1'b0;
    ladder.quad_mask        = '0;
    ladder.quad_instr       = sweep.instr;
    ladder.quad_side        = opp_side;
    ladder.quad_level       = '{default: '0};
    ladder.row_read         = 1'b0;
    ladder.row_instr        = sweep.instr;
    ladder.row_side         = opp_side;
    ladder.row_level        = cur_level;
    ladder.bit_write        = 1'b0;
    ladder.bit_value        = 1'b0;
    ladder.bit_instr        = sweep.instr;
    ladder.bit_side         = opp_side;
    ladder.bit_level        = cur_level;
    ladder.best_instr       = sweep.instr;
    ladder.best_write       = 1'b0;
    ladder.best_write_instr = sweep.instr;
    ladder.best_write_side  = opp_side;
    ladder.best_write_value = '{ladder.row_found, ladder.row_found_level};
    ladder.table_read       = 1'b0;
    ladder.table_instr      = sweep.instr;

    case (state)

      // The matcher reads the first level in the start cycle
      // The start values load whenever the matcher may start a sweep, so no
      // register waits for the late start decision
      S_IDLE: begin
        remaining_n     = sweep.quantity;
        stop_n          = 1'b0;
        refused_n       = 1'b0;
        cur_level_n     = sweep.first_level;
        level_changed_n = 1'b0;
        level_empty_n   = 1'b0;
        refresh_add_n   = '0;
        if (sweep.start) begin
          if (!sweep.fok) begin
            state_n = S_LEVEL_DATA;
          end else if (sweep.stp == STP_NONE) begin
            state_n = S_FOK_ROW;
          end else begin
            state_n = S_FOK_LEVEL;
          end
        end
      end

      // ----------------------------------------------------------------------
      // Fills at one level
      // ----------------------------------------------------------------------

      S_LEVEL_DATA: begin
        level_n    = lv;
        store.read = 1'b1;
        cur_slot_n = lv.head;
        state_n    = S_RECORD;
      end

      S_RECORD: begin
        rec_n           = rd;
        rec_whole_n     = rd.visible == rd.open;
        rec_hidden_n    = rd.open - rd.visible;
        // The fill decisions are taken here from the RAM data into flops
        rec_same_firm_n = rd.firm == sweep.firm;
        rec_tail_n      = rd.next == cur_slot;
        rec_take_all_n  = remaining >= rd.visible;
        rec_last_fill_n = remaining == rd.visible;
        state_n         = S_FILL;
        // The row is read with every record, so the next level comes from a
        // flop when the level empties. The tail compare on the RAM word
        // would come too late for the enable of the row registers.
        ladder.row_read = 1'b1;
      end

      S_FILL: begin
        next_found_n = ladder.row_found;
        next_level_n = ladder.row_found_level;
        next_reach_n = ladder.row_found && reaches(sweep.side, sweep.limit, ladder.row_found_level);
        if (go) begin
          if (same_firm && (sweep.stp == STP_AGGRESSOR)) begin
            stop_n  = 1'b1;
            state_n = S_LEVEL_END;
          end else if (same_firm) begin
            // Self-trade, resting order cancelled
            sweep.emit           = 1'b1;
            sweep.evt.kind       = EVT_CANCELLED;
            sweep.evt.reason     = CXL_STP_RESTING;
            sweep.evt.side       = opp_side;
            sweep.evt.instrument = sweep.instrument;
            sweep.evt.session    = rec.session;
            sweep.evt.order_id   = resting_id;
            sweep.evt.quantity   = TOTAL_W'(rec.open);
            level_n.visible      = level.visible - TOTAL_W'(rec.visible);
            level_n.hidden       = level.hidden - TOTAL_W'(rec_hidden);
            level_changed_n      = 1'b1;
            store.valid_clear    = 1'b1;
            store.free_push      = 1'b1;
            stop_n               = sweep.stp == STP_BOTH;
            if (rec_tail) begin
              level_empty_n = 1'b1;
              state_n       = S_LEVEL_END;
            end else begin
              level_n.head            = rec.next;
              store.write             = 1'b1;
              store.write_slot        = rec.next;
              store.write_mask        = SLICE_PREV;
              store.write_record      = '0;
              store.write_record.prev = rec.next;
              if (sweep.stp == STP_BOTH) begin
                state_n = S_LEVEL_END;
              end else begin
                store.read      = 1'b1;
                store.read_slot = rec.next;
                cur_slot_n      = rec.next;
                state_n         = S_RECORD;
              end
            end
          end else begin
            // Fill against the head order
            sweep.emit                = 1'b1;
            sweep.evt.kind            = EVT_FILL;
            sweep.evt.side            = sweep.side;
            sweep.evt.instrument      = sweep.instrument;
            sweep.evt.session         = sweep.session;
            sweep.evt.order_id        = sweep.order_id;
            sweep.evt.quantity        = TOTAL_W'(fill_qty);
            sweep.evt.leaves          = take_all ? remaining - rec.visible : '0;
            sweep.evt.price           = cur_price;
            sweep.evt.client_id       = sweep.client_id;
            sweep.evt.contra_session  = rec.session;
            sweep.evt.contra_order_id = resting_id;
            sweep.evt.contra_leaves   = fill_open;
            remaining_n               = take_all ? remaining - rec.visible : '0;
            level_n.visible           = take_all ? visible_less_order : visible_less_rest;
            level_changed_n           = 1'b1;
            if (take_all && rec_whole) begin
              store.valid_clear = 1'b1;
              store.free_push   = 1'b1;
              if (rec_tail) begin
                level_empty_n = 1'b1;
                state_n       = S_LEVEL_END;
              end else begin
                level_n.head            = rec.next;
                store.write             = 1'b1;
                store.write_slot        = rec.next;
                store.write_mask        = SLICE_PREV;
                store.write_record      = '0;
                store.write_record.prev = rec.next;
                if (last_fill) begin
                  state_n = S_LEVEL_END;
                end else begin
                  store.read      = 1'b1;
                  store.read_slot = rec.next;
                  cur_slot_n      = rec.next;
                  state_n         = S_RECORD;
                end
              end
            end else if (take_all) begin
              // Iceberg refresh at the back of the level
              refresh_add_n = rec_refresh;
              store.write = 1'b1;
              store.write_record = rec;
              store.write_record.open = rec_hidden;
              store.write_record.visible = rec_refresh;
              if (rec_tail) begin
                store.write_mask = SLICE_QTY;
                if (last_fill) begin
                  state_n = S_SETTLE;
                end else begin
                  store.read = 1'b1;
                  state_n    = S_RECORD;
                end
              end else begin
                store.write_mask = SLICE_QTY | SLICE_PREV | SLICE_NEXT;
                store.write_record.prev = level.tail;
                store.write_record.next = cur_slot;
                level_n.head = rec.next;
                level_n.tail = cur_slot;
                refresh_tail_n = level.tail;
                refresh_next_n = rec.next;
                state_n = S_REFRESH_TAIL;
              end
            end else begin
              store.write                = 1'b1;
              store.write_mask           = SLICE_QTY;
              store.write_record         = rec;
              store.write_record.open    = fill_open;
              store.write_record.visible = rec.visible - remaining;
              state_n                    = S_LEVEL_END;
            end
          end
        end
      end

      S_SETTLE: begin
        state_n = S_LEVEL_END;
      end

      S_REFRESH_TAIL: begin
        if (go) begin
          store.write             = 1'b1;
          store.write_slot        = refresh_tail;
          store.write_mask        = SLICE_NEXT;
          store.write_record      = rec;
          store.write_record.next = cur_slot;
          state_n                 = S_REFRESH_NEXT;
        end
      end

      S_REFRESH_NEXT: begin
        if (go) begin
          store.write             = 1'b1;
          store.write_slot        = refresh_next;
          store.write_mask        = SLICE_PREV;
          store.write_record      = '0;
          store.write_record.prev = refresh_next;
          if (remaining == '0) begin
            state_n = S_LEVEL_END;
          end else begin
            store.read      = 1'b1;
            store.read_slot = refresh_next;
            cur_slot_n      = refresh_next;
            state_n         = S_RECORD;
          end
        end
      end

      // ----------------------------------------------------------------------
      // Leaving a level
      // ----------------------------------------------------------------------

      S_LEVEL_END: begin
        if (go) begin
          if (level_changed) begin
            sweep.emit = 1'b1;
            sweep.evt = level_event(opp_side, sweep.instrument, cur_price,
                                    level_empty ? '0 : level.visible);
          end
          if (level_empty) begin
            ladder.bit_write        = 1'b1;
            ladder.best_write       = 1'b1;
            ladder.best_write_value = '{next_found, next_level};
            if ((remaining != '0) && !stop && next_reach) begin
              cur_level_n       = next_level;
              ladder.read       = 1'b1;
              ladder.read_level = next_level;
              level_changed_n   = 1'b0;
              level_empty_n     = 1'b0;
              state_n           = S_LEVEL_DATA;
            end else begin
              state_n = S_DONE;
            end
          end else begin
            if (level_changed) begin
              ladder.write = 1'b1;
            end
            state_n = S_DONE;
          end
        end
      end

      // ----------------------------------------------------------------------
      // FOK pre-check, read only
      // ----------------------------------------------------------------------

      // Without self-trade prevention the level totals decide
      S_FOK_ROW: begin
        ladder.row_read = 1'b1;
        state_n         = S_FOK_RANGE;
      end

      S_FOK_RANGE: begin
        state_n = S_FOK_SCAN;
      end

      S_FOK_SCAN: begin
        if (fok_covered) begin
          ladder.read       = 1'b1;
          ladder.read_level = sweep.first_level;
          cur_level_n       = sweep.first_level;
          state_n           = S_LEVEL_DATA;
        end else if ((pick_valid == '0) && fok_stage_empty) begin
          refused_n = 1'b1;
          state_n   = S_DONE;
        end else begin
          if (pick_valid != '0) begin
            ladder.quad_read = 1'b1;
            ladder.quad_mask = pick_valid;
            for (int b = 0; b < 4; b++) begin
              ladder.quad_level[b] = pick_level[b];
            end
          end
          fok_scan_step = 1'b1;
        end
      end

      S_FOK_LEVEL: begin
        ladder.read = 1'b1;
        state_n     = S_FOK_LEVEL_DATA;
      end

      S_FOK_LEVEL_DATA: begin
        level_n    = lv;
        store.read = 1'b1;
        cur_slot_n = lv.head;
        state_n    = S_FOK_RECORD;
      end

      S_FOK_RECORD: begin
        rec_n   = rd;
        state_n = S_FOK_WALK;
      end

      // Except for cancel-resting the walk ends at the first same-firm
      // order
      S_FOK_WALK: begin
        state_n = S_FOK_CHECK;
      end

      // The next record is read before the sum is compared, so the read
      // enable waits for no adder; a pass leaves it unused
      S_FOK_CHECK: begin
        if (rec.next != cur_slot) begin
          store.read      = 1'b1;
          store.read_slot = rec.next;
        end
        if (fok_cover_met) begin
          state_n = S_FOK_PASS;
        end else if (fok_same_firm && (sweep.stp != STP_RESTING)) begin
          refused_n = 1'b1;
          state_n   = S_DONE;
        end else if (rec.next == cur_slot) begin
          fok_level_end = sweep.stp != STP_RESTING;
          state_n       = S_FOK_FIND;
        end else begin
          cur_slot_n = rec.next;
          state_n    = S_FOK_RECORD;
        end
      end

      S_FOK_FIND: begin
        ladder.row_read = 1'b1;
        state_n         = S_FOK_RESULT;
      end

      S_FOK_RESULT: begin
        if (fok_sum_met) begin
          state_n = S_FOK_PASS;
        end else if (ladder.row_found && reaches(
                sweep.side, sweep.limit, ladder.row_found_level
            )) begin
          cur_level_n = ladder.row_found_level;
          state_n     = S_FOK_LEVEL;
        end else begin
          refused_n = 1'b1;
          state_n   = S_DONE;
        end
      end

      S_FOK_PASS: begin
        ladder.read       = 1'b1;
        ladder.read_level = sweep.first_level;
        cur_level_n       = sweep.first_level;
        state_n           = S_LEVEL_DATA;
      end

      S_DONE: begin
        state_n = S_IDLE;
      end

      default: begin
      end
    endcase

    // The shown part of a refreshed iceberg joins the level one cycle after
    // the fill, to keep one adder in each path
    if (refresh_due) begin
      level_n.visible = total_plus(level.visible, refresh_add);
      level_n.hidden  = total_minus(level.hidden, refresh_add);
      refresh_add_n   = '0;
    end
  end

  // ==========================================================================
  // Registers
  // ==========================================================================

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      state <= S_IDLE;
    end else if (state != state_n) begin
      state <= state_n;
    end
  end

  // Load enables by state. The start values load whenever the matcher may
  // start a sweep, as above.
  assign start_load = (state == S_IDLE) && sweep.arm;

  always_ff @(posedge clk) begin
    if (start_load || (state == S_FILL)) begin
      remaining <= remaining_n;
      stop      <= stop_n;
    end
  end

  always_ff @(posedge clk) begin
    if (start_load || (state inside {S_FOK_SCAN, S_FOK_CHECK, S_FOK_RESULT})) begin
      refused <= refused_n;
    end
  end

  always_ff @(posedge clk) begin
    if (start_load || (state inside {S_LEVEL_END, S_FOK_SCAN, S_FOK_RESULT, S_FOK_PASS})) begin
      cur_level <= cur_level_n;
    end
  end

  always_ff @(posedge clk) begin
    if (start_load || (state inside {S_FILL, S_LEVEL_END})) begin
      level_changed <= level_changed_n;
      level_empty   <= level_empty_n;
    end
  end

  always_ff @(posedge clk) begin
    if ((state inside {S_LEVEL_DATA, S_FILL, S_FOK_LEVEL_DATA}) || refresh_due) begin
      level <= level_n;
    end
  end

  // The pending refresh enables the level register, so it is reset, and a
  // flag beside it saves the compare with zero
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      refresh_add <= '0;
      refresh_due <= 1'b0;
    end else if (start_load || (state == S_FILL) || refresh_due) begin
      refresh_add <= refresh_add_n;
      refresh_due <= refresh_add_n != '0;
    end
  end

  always_ff @(posedge clk) begin
    if (state == S_DONE) begin
      result_remaining <= remaining;
      result_stopped   <= stop;
      result_refused   <= refused;
    end
  end

  // Price of the current level, formed while its entry is read, a cycle
  // before the first event that carries it
  always_ff @(posedge clk) begin
    if (state == S_LEVEL_DATA) begin
      cur_price <= sweep.base + PRICE_W'(cur_level);
    end
  end

  // Head record and the fill decisions taken from it
  always_ff @(posedge clk) begin
    if (state inside {S_RECORD, S_FOK_RECORD}) begin
      rec <= rec_n;
    end
  end

  always_ff @(posedge clk) begin
    if (state == S_RECORD) begin
      rec_whole     <= rec_whole_n;
      rec_same_firm <= rec_same_firm_n;
      rec_tail      <= rec_tail_n;
      rec_take_all  <= rec_take_all_n;
      rec_last_fill <= rec_last_fill_n;
      rec_hidden    <= rec_hidden_n;
    end
  end

  always_ff @(posedge clk) begin
    if (state inside {S_LEVEL_DATA, S_FILL, S_REFRESH_NEXT, S_FOK_LEVEL_DATA, S_FOK_CHECK}) begin
      cur_slot <= cur_slot_n;
    end
  end

  always_ff @(posedge clk) begin
    if (state == S_FILL) begin
      next_found   <= next_found_n;
      next_reach   <= next_reach_n;
      next_level   <= next_level_n;
      refresh_tail <= refresh_tail_n;
      refresh_next <= refresh_next_n;
    end
  end

endmodule
