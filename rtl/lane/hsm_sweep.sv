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
          hsm_ladder_if.matcher ladder,
          hsm_implied_if.sweep  implied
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
    S_FOK,
    S_IMPLIED,
    S_DONE
  } state_e;

  // Where the real sweep goes on after implied fills
  typedef enum logic [1:0] {
    RESUME_NONE,
    RESUME_HEAD,
    RESUME_NEXT
  } resume_e;

  localparam logic [LANE_W-1:0] LANE_ID = LANE_W'(LANE);

  state_e state, state_n;

  // ==========================================================================
  // Registers
  // ==========================================================================

  logic [QTY_W-1:0] remaining, remaining_n;
  logic stop, stop_n;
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
  logic implied_next, implied_next_n;
  logic head_first, head_first_n;
  resume_e resume, resume_n;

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

  // A level strictly better for the aggressor than another
  function automatic logic better(logic aggressor_side, logic [LEVEL_W-1:0] a,
                                  logic [LEVEL_W-1:0] b);
    return (aggressor_side == SIDE_BUY) ? (a < b) : (a > b);
  endfunction

  assign rd = store.read_record;
  assign lv = ladder.read_entry;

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

  // Requests of the real sweep, which the hand-off passes to the book ports
  // unless the implied engine owns them
  hsm_store_if real_store ();
  hsm_ladder_if real_ladder ();

  // ==========================================================================
  // FOK pre-check
  // ==========================================================================

  logic               start_load;
  logic               fok_level_read;
  logic [LEVEL_W-1:0] fok_read_level;
  logic               fok_row_read;
  logic               fok_record_read;
  logic [ SLOT_W-1:0] fok_read_slot;
  logic               fok_level_data;
  logic               fok_record_load;
  logic               fok_slot_next;
  logic               fok_level_next;
  logic               fok_pass;
  logic               fok_refuse;

  hsm_sweep_fok_check u_fok_check (
      .clk        (clk),
      .rst_n      (rst_n),
      .start_load (start_load),
      .idle       (state == S_IDLE),
      .done       (state == S_DONE),
      .cur_level  (cur_level),
      .cur_slot   (cur_slot),
      .rec        (rec),
      .remaining  (remaining),
      .level_read (fok_level_read),
      .read_level (fok_read_level),
      .row_read   (fok_row_read),
      .record_read(fok_record_read),
      .read_slot  (fok_read_slot),
      .level_data (fok_level_data),
      .record_load(fok_record_load),
      .slot_next  (fok_slot_next),
      .level_next (fok_level_next),
      .pass       (fok_pass),
      .refuse     (fok_refuse),
      .sweep      (sweep),
      .ladder     (ladder),
      .requests   (real_ladder)
  );

  // ==========================================================================
  // Implied fills
  // ==========================================================================

  logic                 implied_ahead;
  logic                 implied_done;
  logic                 implied_remaining_load;
  logic   [  QTY_W-1:0] implied_remaining;
  logic                 implied_stop;
  logic                 implied_emit;
  event_t               implied_evt;
  logic                 implied_head;
  logic                 implied_start;
  logic                 bound_valid;
  logic   [LEVEL_W-1:0] bound_level;

  // The book mux takes the head slot straight from the level data, so the
  // late RAM word meets only its last mux
  assign sweep.head_read = (state == S_LEVEL_DATA) || fok_level_data ||
      ((state == S_IMPLIED) && implied_head);

  // The next real level bounds the implied run: held when the first level
  // waits, or the level that the last row search found
  assign bound_valid = (resume == RESUME_HEAD) || ((resume == RESUME_NEXT) && next_reach);
  assign bound_level = (resume == RESUME_HEAD) ? cur_level : next_level;

  hsm_sweep_hand_off #(
      .LANE(LANE)
  ) u_hand_off (
      .clk           (clk),
      .rst_n         (rst_n),
      .go            (go),
      .arm           (start_load),
      .start         (implied_start),
      .owned         (state == S_IMPLIED),
      .remaining     (remaining),
      .bound_valid   (bound_valid),
      .bound_level   (bound_level),
      .cur_level     (cur_level),
      .cur_slot      (cur_slot),
      .level         (level),
      .rec_gen       (rec.gen),
      .ahead         (implied_ahead),
      .done          (implied_done),
      .remaining_load(implied_remaining_load),
      .remaining_next(implied_remaining),
      .stop_set      (implied_stop),
      .emit          (implied_emit),
      .evt           (implied_evt),
      .head_read     (implied_head),
      .sweep         (sweep),
      .implied       (implied),
      .real_store    (real_store),
      .real_ladder   (real_ladder),
      .store         (store),
      .ladder        (ladder)
  );

  // Result, shown live in S_DONE and held after it, because the working
  // registers reload while the sweep waits for a start
  logic [QTY_W-1:0] result_remaining;
  logic             result_stopped;

  assign sweep.done = state == S_DONE;
  assign sweep.remaining = sweep.done ? remaining : result_remaining;
  assign sweep.stopped = sweep.done ? stop : result_stopped;


  // ==========================================================================
  // Sweep engine
  // ==========================================================================

  always_comb begin
    state_n                      = state;
    remaining_n                  = remaining;
    stop_n                       = stop;
    cur_level_n                  = cur_level;
    level_n                      = level;
    level_changed_n              = level_changed;
    level_empty_n                = level_empty;
    rec_n                        = rec;
    rec_whole_n                  = rec_whole;
    rec_same_firm_n              = rec_same_firm;
    rec_tail_n                   = rec_tail;
    rec_take_all_n               = rec_take_all;
    rec_last_fill_n              = rec_last_fill;
    rec_hidden_n                 = rec_hidden;
    refresh_add_n                = refresh_add;
    cur_slot_n                   = cur_slot;
    refresh_tail_n               = refresh_tail;
    next_found_n                 = next_found;
    next_reach_n                 = next_reach;
    next_level_n                 = next_level;
    refresh_next_n               = refresh_next;
    implied_next_n               = implied_next;
    head_first_n                 = head_first;
    resume_n                     = resume;
    implied_start                = 1'b0;

    sweep.emit                   = 1'b0;
    sweep.evt                    = '0;

    real_store.read              = fok_record_read;
    real_store.read_slot         = fok_read_slot;
    real_store.write             = 1'b0;
    real_store.write_slot        = cur_slot;
    real_store.write_mask        = SLICE_ALL;
    real_store.write_record      = rec;
    real_store.valid_clear       = 1'b0;
    real_store.free_push         = 1'b0;

    real_ladder.read             = fok_level_read;
    real_ladder.read_level       = fok_read_level;
    real_ladder.write            = 1'b0;
    real_ladder.row_read         = fok_row_read;
    real_ladder.bit_write        = 1'b0;
    real_ladder.best_write       = 1'b0;
    real_ladder.best_write_value = '{ladder.row_found, ladder.row_found_level};

    case (state)

      // The matcher reads the first level in the start cycle
      // The start values load whenever the matcher may start a sweep, so no
      // register waits for the late start decision
      S_IDLE: begin
        remaining_n     = sweep.quantity;
        stop_n          = 1'b0;
        cur_level_n     = sweep.first_level;
        level_changed_n = 1'b0;
        level_empty_n   = 1'b0;
        refresh_add_n   = '0;
        head_first_n    = 1'b1;
        resume_n        = RESUME_NONE;
        if (sweep.start) begin
          if (!sweep.fok && !sweep.real_cross) begin
            implied_start = 1'b1;
            state_n       = S_IMPLIED;
          end else if (!sweep.fok) begin
            state_n = S_LEVEL_DATA;
          end else begin
            state_n = S_FOK;
          end
        end
      end

      // ----------------------------------------------------------------------
      // Fills at one level
      // ----------------------------------------------------------------------

      // Implied liquidity strictly better than the first level goes first.
      // The head read goes out all the same, so that its enable waits for
      // no candidate compare.
      S_LEVEL_DATA: begin
        level_n         = lv;
        real_store.read = 1'b1;
        cur_slot_n      = lv.head;
        head_first_n    = 1'b0;
        if (head_first && implied_ahead && better(sweep.side, implied.cand_level, cur_level)) begin
          implied_start = 1'b1;
          resume_n      = RESUME_HEAD;
          state_n       = S_IMPLIED;
        end else begin
          state_n = S_RECORD;
        end
      end

      S_RECORD: begin
        rec_n                = rd;
        rec_whole_n          = rd.visible == rd.open;
        rec_hidden_n         = rd.open - rd.visible;
        // The fill decisions are taken here from the RAM data into flops
        rec_same_firm_n      = rd.firm == sweep.firm;
        rec_tail_n           = rd.next == cur_slot;
        rec_take_all_n       = remaining >= rd.visible;
        rec_last_fill_n      = remaining == rd.visible;
        state_n              = S_FILL;
        // The row is read with every record, so the next level comes from a
        // flop when the level empties. The tail compare on the RAM word
        // would come too late for the enable of the row registers.
        real_ladder.row_read = 1'b1;
      end

      S_FILL: begin
        next_found_n = ladder.row_found;
        next_level_n = ladder.row_found_level;
        next_reach_n = ladder.row_found && reaches(sweep.side, sweep.limit, ladder.row_found_level);
        implied_next_n = implied_ahead &&
            (!next_reach_n || better(sweep.side, implied.cand_level, ladder.row_found_level));
        if (go) begin
          if (same_firm && (sweep.stp == STP_AGGRESSOR)) begin
            stop_n  = 1'b1;
            state_n = S_LEVEL_END;
          end else if (same_firm) begin
            // Self-trade, resting order cancelled
            sweep.emit             = 1'b1;
            sweep.evt.kind         = EVT_CANCELLED;
            sweep.evt.reason       = CXL_STP_RESTING;
            sweep.evt.side         = opp_side;
            sweep.evt.instrument   = sweep.instrument;
            sweep.evt.session      = rec.session;
            sweep.evt.order_id     = resting_id;
            sweep.evt.quantity     = TOTAL_W'(rec.open);
            level_n.visible        = level.visible - TOTAL_W'(rec.visible);
            level_n.hidden         = level.hidden - TOTAL_W'(rec_hidden);
            level_changed_n        = 1'b1;
            real_store.valid_clear = 1'b1;
            real_store.free_push   = 1'b1;
            stop_n                 = sweep.stp == STP_BOTH;
            if (rec_tail) begin
              level_empty_n = 1'b1;
              state_n       = S_LEVEL_END;
            end else begin
              level_n.head                 = rec.next;
              real_store.write             = 1'b1;
              real_store.write_slot        = rec.next;
              real_store.write_mask        = SLICE_PREV;
              real_store.write_record      = '0;
              real_store.write_record.prev = rec.next;
              if (sweep.stp == STP_BOTH) begin
                state_n = S_LEVEL_END;
              end else begin
                real_store.read      = 1'b1;
                real_store.read_slot = rec.next;
                cur_slot_n           = rec.next;
                state_n              = S_RECORD;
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
              real_store.valid_clear = 1'b1;
              real_store.free_push   = 1'b1;
              if (rec_tail) begin
                level_empty_n = 1'b1;
                state_n       = S_LEVEL_END;
              end else begin
                level_n.head                 = rec.next;
                real_store.write             = 1'b1;
                real_store.write_slot        = rec.next;
                real_store.write_mask        = SLICE_PREV;
                real_store.write_record      = '0;
                real_store.write_record.prev = rec.next;
                if (last_fill) begin
                  state_n = S_LEVEL_END;
                end else begin
                  real_store.read      = 1'b1;
                  real_store.read_slot = rec.next;
                  cur_slot_n           = rec.next;
                  state_n              = S_RECORD;
                end
              end
            end else if (take_all) begin
              // Iceberg refresh at the back of the level
              refresh_add_n = rec_refresh;
              real_store.write = 1'b1;
              real_store.write_record = rec;
              real_store.write_record.open = rec_hidden;
              real_store.write_record.visible = rec_refresh;
              if (rec_tail) begin
                real_store.write_mask = SLICE_QTY;
                if (last_fill) begin
                  state_n = S_SETTLE;
                end else begin
                  real_store.read = 1'b1;
                  state_n    = S_RECORD;
                end
              end else begin
                real_store.write_mask = SLICE_QTY | SLICE_PREV | SLICE_NEXT;
                real_store.write_record.prev = level.tail;
                real_store.write_record.next = cur_slot;
                level_n.head = rec.next;
                level_n.tail = cur_slot;
                refresh_tail_n = level.tail;
                refresh_next_n = rec.next;
                state_n = S_REFRESH_TAIL;
              end
            end else begin
              real_store.write                = 1'b1;
              real_store.write_mask           = SLICE_QTY;
              real_store.write_record         = rec;
              real_store.write_record.open    = fill_open;
              real_store.write_record.visible = rec.visible - remaining;
              state_n                         = S_LEVEL_END;
            end
          end
        end
      end

      S_SETTLE: begin
        state_n = S_LEVEL_END;
      end

      S_REFRESH_TAIL: begin
        if (go) begin
          real_store.write             = 1'b1;
          real_store.write_slot        = refresh_tail;
          real_store.write_mask        = SLICE_NEXT;
          real_store.write_record      = rec;
          real_store.write_record.next = cur_slot;
          state_n                      = S_REFRESH_NEXT;
        end
      end

      S_REFRESH_NEXT: begin
        if (go) begin
          real_store.write             = 1'b1;
          real_store.write_slot        = refresh_next;
          real_store.write_mask        = SLICE_PREV;
          real_store.write_record      = '0;
          real_store.write_record.prev = refresh_next;
          if (remaining == '0) begin
            state_n = S_LEVEL_END;
          end else begin
            real_store.read      = 1'b1;
            real_store.read_slot = refresh_next;
            cur_slot_n           = refresh_next;
            state_n              = S_RECORD;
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
            real_ladder.bit_write        = 1'b1;
            real_ladder.best_write       = 1'b1;
            real_ladder.best_write_value = '{next_found, next_level};
            if ((remaining != '0) && !stop && implied_next) begin
              implied_start   = 1'b1;
              resume_n        = RESUME_NEXT;
              level_changed_n = 1'b0;
              level_empty_n   = 1'b0;
              state_n         = S_IMPLIED;
            end else if ((remaining != '0) && !stop && next_reach) begin
              cur_level_n            = next_level;
              real_ladder.read       = 1'b1;
              real_ladder.read_level = next_level;
              level_changed_n        = 1'b0;
              level_empty_n          = 1'b0;
              state_n                = S_LEVEL_DATA;
            end else begin
              state_n = S_DONE;
            end
          end else begin
            if (level_changed) begin
              real_ladder.write = 1'b1;
            end
            state_n = S_DONE;
          end
        end
      end

      // ----------------------------------------------------------------------
      // FOK pre-check, read only
      // ----------------------------------------------------------------------

      // The pre-check drives the reads and loads the level, record and
      // position registers as it walks
      S_FOK: begin
        if (fok_level_data) begin
          level_n    = lv;
          cur_slot_n = lv.head;
        end
        if (fok_record_load) begin
          rec_n = rd;
        end
        if (fok_slot_next) begin
          cur_slot_n = rec.next;
        end
        if (fok_level_next) begin
          cur_level_n = ladder.row_found_level;
        end
        if (fok_pass) begin
          cur_level_n = sweep.first_level;
          state_n     = S_LEVEL_DATA;
        end else if (fok_refuse) begin
          state_n = S_DONE;
        end
      end

      // ----------------------------------------------------------------------
      // Implied fills, then back to the real level that bounds them
      // ----------------------------------------------------------------------

      S_IMPLIED: begin
        sweep.emit = implied_emit;
        sweep.evt  = implied_evt;
        if (implied_remaining_load) begin
          remaining_n = implied_remaining;
        end
        if (implied_stop) begin
          stop_n = 1'b1;
        end
        if (implied_done && go) begin
          if ((remaining == '0) || stop) begin
            state_n = S_DONE;
          end else if (resume == RESUME_HEAD) begin
            real_store.read      = 1'b1;
            real_store.read_slot = level.head;
            cur_slot_n           = level.head;
            state_n              = S_RECORD;
          end else if ((resume == RESUME_NEXT) && next_reach) begin
            cur_level_n            = next_level;
            real_ladder.read       = 1'b1;
            real_ladder.read_level = next_level;
            state_n                = S_LEVEL_DATA;
          end else begin
            state_n = S_DONE;
          end
        end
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
    if (start_load || (state == S_FILL) || implied_remaining_load || implied_stop) begin
      remaining <= remaining_n;
      stop      <= stop_n;
    end
  end

  always_ff @(posedge clk) begin
    if (start_load || (state inside {S_LEVEL_END, S_FOK}) ||
        ((state == S_IMPLIED) && implied_done)) begin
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
    if ((state inside {S_LEVEL_DATA, S_FILL}) || fok_level_data || refresh_due) begin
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
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      head_first <= 1'b0;
      resume     <= RESUME_NONE;
    end else if (start_load || (state inside {S_LEVEL_DATA, S_LEVEL_END})) begin
      head_first <= head_first_n;
      resume     <= resume_n;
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
    if ((state == S_RECORD) || fok_record_load) begin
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
    if ((state inside {S_LEVEL_DATA, S_FILL, S_REFRESH_NEXT, S_FOK}) ||
        ((state == S_IMPLIED) && implied_done)) begin
      cur_slot <= cur_slot_n;
    end
  end

  always_ff @(posedge clk) begin
    if (state == S_FILL) begin
      next_found   <= next_found_n;
      next_reach   <= next_reach_n;
      next_level   <= next_level_n;
      implied_next <= implied_next_n;
      refresh_tail <= refresh_tail_n;
      refresh_next <= refresh_next_n;
    end
  end

endmodule
