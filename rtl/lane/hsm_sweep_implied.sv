// ============================================================================
// hsm_sweep_implied.sv : two-head fill of implied liquidity
// ============================================================================

module hsm_sweep_implied
  import hsm_pkg::*;
  import hsm_lane_pkg::*;
#(
    parameter int LANE = 0
) (
    input  logic                               clk,
    input  logic                               rst_n,
    input  logic                               go,
    input  logic                               arm,
    input  logic                               start,
    input  logic                               owned,
    input  logic                 [  QTY_W-1:0] remaining,
    input  logic                               bound_valid,
    input  logic                 [LEVEL_W-1:0] bound_level,
    output logic                               ahead,
    output logic                               done,
    output logic                               remaining_load,
    output logic                 [  QTY_W-1:0] remaining_next,
    output logic                               stop_set,
    output logic                               emit,
    output event_t                             evt,
    output logic                               head_read,
           hsm_sweep_if.sweep                  sweep,
           hsm_implied_if.sweep                implied,
           hsm_store_if.matcher                store,
           hsm_ladder_if.matcher               ladder
);

  // ==========================================================================
  // States
  // ==========================================================================

  typedef enum logic [3:0] {
    S_IDLE,
    S_CHECK,
    S_FILL,
    S_SOURCE_A,
    S_SOURCE_B,
    S_CANCEL_A,
    S_CANCEL_B,
    S_EMPTY_A,
    S_EMPTY_B,
    S_FINISH,
    S_DONE
  } state_e;

  localparam int A = 0;
  localparam int B = 1;
  localparam int WAIT_W = $clog2(CAND_LATENCY + 1);
  localparam logic [WAIT_W-1:0] WAIT_LOAD = WAIT_W'(CAND_LATENCY - 1);

  state_e state, state_n;

  // ==========================================================================
  // Registers
  // ==========================================================================

  // Candidate
  implied_source_t source[2], source_n[2];
  logic [LEVEL_W-1:0] implied_level;
  logic price_due, price_due_n;
  logic [PRICE_W-1:0] implied_price;
  logic [PRICE_W-1:0] source_price  [2];
  logic [ WAIT_W-1:0] cand_wait;
  logic cancelling, cancelling_n;
  logic stale, stale_n;

  // Source levels and head records
  level_t level[2];
  logic [SLOT_W-1:0] head[2];
  record_t rec[2];
  logic whole[2];
  logic tail[2];
  logic same_firm[2];
  logic [1:0] level_ok, level_ok_n;
  logic [1:0] record_ok, record_ok_n;
  logic [1:0] level_fetch, level_fetch_n;
  logic [1:0] level_due, level_due_n;
  logic [1:0] record_due, record_due_n;
  logic [1:0] emptied, emptied_n;

  // Book updates left over from a fill or cancel
  logic [1:0] job_level_set;
  logic [1:0] job_clear_set;
  logic [1:0] job_tail_set;
  logic [1:0] job_head_set;
  logic [1:0] job_link_set;
  logic [1:0] job_qty_set;
  logic [1:0] job_free_set;
  logic [SLOT_W-1:0] old_slot[2];
  logic [GEN_W-1:0] old_gen[2];
  logic [SLOT_W-1:0] old_tail[2];
  logic [QTY_W-1:0] new_open[2];
  logic [QTY_W-1:0] new_visible[2];
  logic [1:0] refresh_due, refresh_due_n;

  // ==========================================================================
  // Helpers
  // ==========================================================================

  logic latch;
  logic [1:0] prefetch;
  logic ahead_read;
  logic keep[2];
  logic fill_step;
  logic cancel_step[2];
  logic prep;
  logic jobs_idle;
  logic records_idle;
  logic records_idle_on_go;
  logic fetching;
  logic ready;
  logic stp_hit;
  logic used[2];
  logic [QTY_W-1:0] qty;
  logic [1:0] level_issue;
  logic [1:0] record_issue;
  logic [1:0] best_issue;
  logic [1:0] level_hold;
  logic [1:0] level_change;
  logic [1:0] next_head;
  logic early_read;
  logic early_source;
  logic [1:0] emptying;
  logic early_clear;
  logic early_clear_source;
  logic clear_due;
  logic trusted;
  logic cand_ok;
  logic current;
  logic [INSTR_W-1:0] cand_spread;
  event_t fill_event;
  event_t cancel_event;
  logic held;
  event_t held_event;
  logic flush;
  logic run_end;
  logic [TOTAL_W-1:0] level_visible[2];
  state_e after_fill;
  state_e after_cancel;

  function automatic logic better(logic aggressor_side, logic [LEVEL_W-1:0] a,
                                  logic [LEVEL_W-1:0] b);
    return (aggressor_side == SIDE_BUY) ? (a < b) : (a > b);
  endfunction

  assign trusted = cand_wait == '0;
  // The candidate follows its instrument a cycle late, so the instrument is
  // taken from the command's own lookup, which holds it from the cycle the
  // command is taken. The aggressor register follows only a cycle later.
  assign implied.cand_instr = implied.look_instr;
  assign implied.cand_side = sweep.side;

  assign ahead = !sweep.fok && trusted && implied.cand_valid && reaches(
      sweep.side, sweep.limit, implied.cand_level
  );
  assign cand_ok = implied.cand_valid && reaches(
      sweep.side, sweep.limit, implied.cand_level
  ) && (!bound_valid || better(
      sweep.side, implied.cand_level, bound_level
  ));
  assign done = state == S_DONE;

  assign fetching = state inside {S_CHECK, S_FILL, S_SOURCE_A, S_SOURCE_B, S_CANCEL_A,
                                  S_CANCEL_B, S_EMPTY_A, S_EMPTY_B};
  assign ready = (record_ok == 2'b11) && !price_due && records_idle;
  assign stp_hit = (sweep.stp != STP_NONE) && (same_firm[A] || same_firm[B]);

  // A head used up whole with others behind it hands over to the next
  // order, whose record no write of this fill changes but its prev link.
  // It is read in the fill cycle itself, source A first.
  for (genvar s = 0; s < 2; s++) begin : g_next_head
    assign next_head[s] = used[s] && whole[s] && !tail[s];
  end

  assign early_read   = fill_step && (next_head != '0);
  assign early_source = !next_head[A];

  // An emptied level clears its bit and searches its row in the fill cycle,
  // so its new best reaches the candidate a cycle sooner. A second emptied
  // level follows as a left-over job.
  for (genvar s = 0; s < 2; s++) begin : g_emptying
    assign emptying[s] = used[s] && whole[s] && tail[s];
  end

  assign early_clear = fill_step && (emptying != '0);
  assign early_clear_source = !emptying[A];

  // An early clear as it goes out once go is asserted, which steers the row
  // address without waiting for go. It follows the fill step of S_FILL.
  assign clear_due = (state == S_FILL) && (record_ok == 2'b11) && !price_due &&
      records_idle_on_go && !stale && !stp_hit && (emptying != '0);

  // Source of the fill report, cancel or emptied level of this step
  assign current = state inside {S_SOURCE_B, S_CANCEL_B, S_EMPTY_B};

  // The spread of a relation is source A when the aggressor is a front leg,
  // where both sources lie on one side, and source B otherwise. A spread
  // aggressor has one relation, so the pick does not matter there.
  assign cand_spread = (implied.cand_source[A].side == implied.cand_source[B].side) ?
      implied.cand_source[A].instrument : implied.cand_source[B].instrument;

  // An iceberg's new shown part reaches its level a cycle after the fill,
  // and the level is written only after that
  assign level_hold = refresh_due;

  // ==========================================================================
  // Source levels and head records
  // ==========================================================================

  hsm_sweep_implied_heads #(
      .LANE(LANE)
  ) u_heads (
      .clk         (clk),
      .level_due   (level_due),
      .record_due  (record_due),
      .read_entry  (ladder.read_entry),
      .read_record (store.read_record),
      .remaining   (remaining),
      .firm        (sweep.firm),
      .refresh_due (refresh_due),
      .prep        (prep),
      .fill_step   (fill_step),
      .cancel_step (cancel_step),
      .current     (current),
      .source      (source),
      .source_price(source_price),
      .level       (level),
      .head        (head),
      .rec         (rec),
      .whole       (whole),
      .tail        (tail),
      .same_firm   (same_firm),
      .used        (used),
      .qty         (qty),
      .visible_next(level_visible),
      .old_slot    (old_slot),
      .old_gen     (old_gen),
      .old_tail    (old_tail),
      .new_open    (new_open),
      .new_visible (new_visible),
      .fill_event  (fill_event),
      .cancel_event(cancel_event)
  );

  // ==========================================================================
  // Level events at the end of a run
  // ==========================================================================

  hsm_sweep_implied_held u_held (
      .clk         (clk),
      .rst_n       (rst_n),
      .latch       (latch),
      .cand_spread (cand_spread),
      .level_change(level_change),
      .refresh_due (refresh_due),
      .emptied     (emptied_n),
      .source      (source),
      .source_price(source_price),
      .visible     (level_visible),
      .flush       (flush),
      .run_end     (run_end),
      .held        (held),
      .held_event  (held_event)
  );

  // The level data of a fetched source steers the head read in the book mux
  assign head_read = fetching && (level_due != '0);

  // ==========================================================================
  // Book requests
  // ==========================================================================

  hsm_sweep_implied_port u_port (
      .clk               (clk),
      .rst_n             (rst_n),
      .go                (go),
      .fetching          (fetching),
      .level_fetch       (level_fetch),
      .level_due         (level_due),
      .level_ok          (level_ok),
      .record_due        (record_due),
      .record_ok         (record_ok),
      .source            (source),
      .level             (level),
      .head              (head),
      .old_slot          (old_slot),
      .old_gen           (old_gen),
      .old_tail          (old_tail),
      .new_open          (new_open),
      .new_visible       (new_visible),
      .job_tail_set      (job_tail_set),
      .job_head_set      (job_head_set),
      .job_link_set      (job_link_set),
      .job_qty_set       (job_qty_set),
      .job_free_set      (job_free_set),
      .job_level_set     (job_level_set),
      .job_clear_set     (job_clear_set),
      .level_hold        (level_hold),
      .early_read        (early_read),
      .early_source      (early_source),
      .early_slot        (rec[early_source].next),
      .early_clear       (early_clear),
      .early_clear_source(early_clear_source),
      .clear_due         (clear_due),
      .level_issue       (level_issue),
      .record_issue      (record_issue),
      .best_issue        (best_issue),
      .jobs_idle         (jobs_idle),
      .records_idle      (records_idle),
      .records_idle_on_go(records_idle_on_go),
      .store             (store),
      .ladder            (ladder)
  );

  // ==========================================================================
  // Engine
  // ==========================================================================

  // Where a fill goes on once its reports and emptied levels are out
  always_comb begin
    if (remaining == '0) begin
      after_fill = S_FINISH;
    end else if (emptied != '0) begin
      after_fill = S_CHECK;
    end else begin
      after_fill = S_FILL;
    end
  end

  always_comb begin
    if (sweep.stp == STP_BOTH) begin
      after_cancel = S_FINISH;
    end else if (emptied != '0) begin
      after_cancel = S_CHECK;
    end else begin
      after_cancel = S_FILL;
    end
  end

  always_comb begin
    state_n        = state;
    price_due_n    = 1'b0;
    cancelling_n   = cancelling;
    stale_n        = stale;
    level_ok_n     = level_ok;
    record_ok_n    = record_ok;
    level_fetch_n  = level_fetch & ~level_issue;
    level_due_n    = level_issue;
    record_due_n   = record_issue;
    emptied_n      = emptied;
    refresh_due_n  = '0;
    latch          = 1'b0;
    prefetch       = '0;
    ahead_read     = 1'b0;
    source_n       = source;
    keep           = '{default: 1'b0};
    fill_step      = 1'b0;
    cancel_step    = '{default: 1'b0};
    level_change   = '0;
    prep           = 1'b0;
    remaining_load = 1'b0;
    remaining_next = remaining - qty;
    stop_set       = 1'b0;
    flush          = 1'b0;
    run_end        = 1'b0;
    emit           = 1'b0;
    evt            = '0;
    job_level_set  = '0;
    job_clear_set  = '0;
    job_tail_set   = '0;
    job_head_set   = '0;
    job_link_set   = '0;
    job_qty_set    = '0;
    job_free_set   = '0;

    // ------------------------------------------------------------------------
    // Captures of the reads of the last cycle
    // ------------------------------------------------------------------------

    for (int s = 0; s < 2; s++) begin
      if (level_due[s]) begin
        level_ok_n[s] = 1'b1;
      end
      if (record_due[s]) begin
        record_ok_n[s] = 1'b1;
      end
    end

    // The new best level of an emptied source is read while the candidate
    // settles. It is kept if the candidate names it.
    for (int s = 0; s < 2; s++) begin
      if (best_issue[s] && ladder.row_found) begin
        prefetch[s]       = 1'b1;
        source_n[s].level = ladder.row_found_level;
        level_fetch_n[s]  = 1'b1;
      end
    end

    // A new aggressor drops every source kept from the last sweep, because
    // other commands may have changed those books since
    if (arm) begin
      level_ok_n    = '0;
      record_ok_n   = '0;
      level_fetch_n = '0;
    end

    case (state)

      // The candidate of the start cycle may miss the last writes of the
      // command before, so its sources are only read ahead here and taken
      // when the check a cycle later names them again
      S_IDLE, S_DONE: begin
        if (start) begin
          stale_n = record_ok != '0;
          state_n = S_CHECK;
          if (implied.cand_valid) begin
            ahead_read = 1'b1;
            source_n   = implied.cand_source;
            for (int s = 0; s < 2; s++) begin
              if (!(level_ok_n[s] && (source[s] == implied.cand_source[s]))) begin
                level_ok_n[s]    = 1'b0;
                record_ok_n[s]   = 1'b0;
                level_due_n[s]   = 1'b0;
                record_due_n[s]  = 1'b0;
                level_fetch_n[s] = 1'b1;
              end
            end
          end
        end else if (state == S_DONE && !owned) begin
          state_n = S_IDLE;
        end
      end

      // ----------------------------------------------------------------------
      // Fill or self-trade decision on both heads
      // ----------------------------------------------------------------------

      // Compares of a head kept from an earlier run are taken again, because
      // real fills changed the remaining quantity since
      S_FILL: begin
        if (ready && stale) begin
          prep    = 1'b1;
          stale_n = 1'b0;
        end else if (ready && stp_hit) begin
          if (sweep.stp == STP_AGGRESSOR) begin
            stop_set = 1'b1;
            state_n  = S_FINISH;
          end else begin
            cancelling_n = 1'b1;
            state_n      = same_firm[A] ? S_CANCEL_A : S_CANCEL_B;
          end
        end else if (ready && go) begin
          fill_step      = 1'b1;
          level_change   = 2'b11;
          cancelling_n   = 1'b0;
          remaining_load = 1'b1;
          emit           = 1'b1;
          evt.kind       = EVT_IMPLIED;
          evt.aggressor  = 1'b1;
          evt.side       = sweep.side;
          evt.instrument = sweep.instrument;
          evt.session    = sweep.session;
          evt.order_id   = sweep.order_id;
          evt.quantity   = TOTAL_W'(qty);
          evt.leaves     = remaining - qty;
          evt.price      = implied_price;
          evt.client_id  = sweep.client_id;
          for (int s = 0; s < 2; s++) begin
            job_level_set[s] = 1'b1;
            if (!used[s]) begin
              job_qty_set[s] = 1'b1;
            end else if (whole[s] && tail[s]) begin
              job_free_set[s]  = 1'b1;
              job_level_set[s] = 1'b0;
              job_clear_set[s] = 1'b1;
              emptied_n[s]     = 1'b1;
              level_ok_n[s]    = 1'b0;
              record_ok_n[s]   = 1'b0;
            end else if (whole[s]) begin
              job_free_set[s] = 1'b1;
              job_link_set[s] = 1'b1;
              record_ok_n[s]  = 1'b0;
            end else if (tail[s]) begin
              // Iceberg alone at its level, shown again in place
              job_qty_set[s]   = 1'b1;
              refresh_due_n[s] = 1'b1;
              record_ok_n[s]   = 1'b0;
            end else begin
              // Iceberg moved behind the others, three record writes
              job_tail_set[s]  = 1'b1;
              job_head_set[s]  = 1'b1;
              job_link_set[s]  = 1'b1;
              refresh_due_n[s] = 1'b1;
              record_ok_n[s]   = 1'b0;
            end
          end
          state_n = S_SOURCE_A;
        end
      end

      S_SOURCE_A, S_SOURCE_B: begin
        if (go) begin
          emit = 1'b1;
          evt  = fill_event;
          if (state == S_SOURCE_A) begin
            state_n = S_SOURCE_B;
          end else if (emptied[A]) begin
            state_n = S_EMPTY_A;
          end else if (emptied[B]) begin
            state_n = S_EMPTY_B;
          end else begin
            state_n = after_fill;
          end
        end
      end

      // ----------------------------------------------------------------------
      // Same-firm heads cancelled, source A first
      // ----------------------------------------------------------------------

      S_CANCEL_A, S_CANCEL_B: begin
        if (go) begin
          cancel_step[current] = 1'b1;
          level_change[current] = 1'b1;
          emit = 1'b1;
          evt = cancel_event;
          job_free_set[current] = 1'b1;
          record_ok_n[current] = 1'b0;
          if (tail[current]) begin
            job_clear_set[current] = 1'b1;
            emptied_n[current]     = 1'b1;
            level_ok_n[current]    = 1'b0;
            state_n                = current ? S_EMPTY_B : S_EMPTY_A;
          end else begin
            job_level_set[current] = 1'b1;
            job_link_set[current]  = 1'b1;
            if (!current && same_firm[B]) begin
              state_n = S_CANCEL_B;
            end else begin
              state_n = after_cancel;
            end
          end
        end
      end

      // ----------------------------------------------------------------------
      // Emptied source levels, reported at once
      // ----------------------------------------------------------------------

      S_EMPTY_A, S_EMPTY_B: begin
        if (go) begin
          emit = 1'b1;
          evt = level_event(source[current].side, source[current].instrument, source_price[current],
                            '0);
          if (cancelling) begin
            state_n = (!current && same_firm[B]) ? S_CANCEL_B : after_cancel;
          end else begin
            state_n = (!current && emptied[B]) ? S_EMPTY_B : after_fill;
          end
        end
      end

      // ----------------------------------------------------------------------
      // End of the run
      // ----------------------------------------------------------------------

      // Source levels still holding orders report their totals here, and
      // every left-over write goes out before the real sweep takes the ports
      S_FINISH: begin
        if (held) begin
          if (go) begin
            emit  = 1'b1;
            evt   = held_event;
            flush = 1'b1;
          end
        end else if (jobs_idle) begin
          run_end = 1'b1;
          state_n = S_DONE;
        end
      end

      default: begin
      end
    endcase

    // ------------------------------------------------------------------------
    // Candidate check
    // ------------------------------------------------------------------------

    // Taken in S_CHECK, or beside the last event of an emptied level when
    // the candidate is trusted by then. A source that stays at the same
    // level keeps its level and head, and a read under way for it goes on.
    if ((state inside {S_CHECK, S_EMPTY_A, S_EMPTY_B}) && (state_n == S_CHECK) && trusted &&
        jobs_idle) begin
      if (cand_ok) begin
        latch        = 1'b1;
        price_due_n  = 1'b1;
        cancelling_n = 1'b0;
        emptied_n    = '0;
        source_n     = implied.cand_source;
        for (int s = 0; s < 2; s++) begin
          keep[s] = (level_ok[s] || level_fetch[s] || level_due[s]) &&
              (source[s].instr == implied.cand_source[s].instr) &&
              (source[s].side == implied.cand_source[s].side) &&
              (source[s].level == implied.cand_source[s].level);
          if (!keep[s]) begin
            level_ok_n[s]    = 1'b0;
            record_ok_n[s]   = 1'b0;
            level_due_n[s]   = 1'b0;
            record_due_n[s]  = 1'b0;
            level_fetch_n[s] = 1'b1;
          end
        end
        state_n = S_FILL;
      end else begin
        state_n = S_FINISH;
      end
    end

    // Cancel-both stops the sweep once its cancels are out
    if (cancelling && (sweep.stp == STP_BOTH) && (state != S_FINISH) && (state_n == S_FINISH)) begin
      stop_set = 1'b1;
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

  // Control flags
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      price_due   <= 1'b0;
      cancelling  <= 1'b0;
      stale       <= 1'b0;
      level_ok    <= '0;
      record_ok   <= '0;
      level_fetch <= '0;
      level_due   <= '0;
      record_due  <= '0;
      emptied     <= '0;
      refresh_due <= '0;
    end else begin
      if ({price_due, cancelling, stale, emptied, refresh_due} !=
          {price_due_n, cancelling_n, stale_n, emptied_n, refresh_due_n}) begin
        {price_due, cancelling, stale, emptied, refresh_due} <= {
          price_due_n, cancelling_n, stale_n, emptied_n, refresh_due_n
        };
      end
      if ({level_ok, record_ok, level_fetch} != {level_ok_n, record_ok_n, level_fetch_n}) begin
        {level_ok, record_ok, level_fetch} <= {level_ok_n, record_ok_n, level_fetch_n};
      end
      if ({level_due, record_due} != {level_due_n, record_due_n}) begin
        {level_due, record_due} <= {level_due_n, record_due_n};
      end
    end
  end

  // The candidate is trusted once the last best price written to a source
  // is CAND_LATENCY cycles old. The trailing stage of the command before
  // runs a cycle ahead of the start, so no wait is needed at the start.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      cand_wait <= '0;
    end else if (ladder.best_write) begin
      cand_wait <= WAIT_LOAD;
    end else if (cand_wait != '0) begin
      cand_wait <= cand_wait - 1'b1;
    end
  end

  // Candidate and prices
  always_ff @(posedge clk) begin
    if (latch) begin
      implied_level <= implied.cand_level;
    end
  end

  for (genvar s = 0; s < 2; s++) begin : g_candidate
    always_ff @(posedge clk) begin
      if (latch || ahead_read || prefetch[s]) begin
        source[s] <= source_n[s];
      end
    end
  end

  always_ff @(posedge clk) begin
    if (price_due) begin
      implied_price <= sweep.base + PRICE_W'(implied_level);
      for (int s = 0; s < 2; s++) begin
        source_price[s] <= source[s].base + PRICE_W'(source[s].level);
      end
    end
  end

endmodule
