// ============================================================================
// hsm_matcher_command.sv : matcher command state machine and aggressor
// ============================================================================

module hsm_matcher_command
  import hsm_pkg::*;
  import hsm_lane_pkg::*;
#(
    parameter int LANE = 0
) (
    input  logic                  clk,
    input  logic                  rst_n,
    input  logic                  in_valid,
    output logic                  in_ready,
    input  lane_cmd_t             in_cmd,
    input  logic                  go,
    input  logic                  post_valid,
    input  logic                  book_settled,
    input  logic                  tops_behind,
    output logic                  tops_defer,
    output logic                  step_mark,
    output logic                  post_step_n,
    output logic                  cmd_last,
    output logic                  emit,
    output event_t                emit_evt,
    output logic                  finish,
    output logic                  post_load,
    output trail_t                post_n,
    output logic                  sweep_owns,
    output logic                  cancel_owns,
    output logic                  uncross_owns,
    output logic                  quiet,
           hsm_store_if.matcher   own_store,
           hsm_ladder_if.matcher  own_ladder,
           hsm_sweep_if.matcher   sweep,
           hsm_cancel_if.matcher  cancel,
           hsm_uncross_if.matcher uncross,
           hsm_implied_if.matcher implied
);


  // ==========================================================================
  // States
  // ==========================================================================

  typedef enum logic [3:0] {
    S_IDLE,
    S_ADD_LOOK,
    S_ADD_DECIDE,
    S_REST,
    S_REST_DATA,
    S_SWEEP,
    S_REMAINDER,
    S_CANCEL,
    S_UNCROSS,
    S_END_ONLY,
    S_TOPS_WAIT,
    S_TOPS
  } state_e;

  state_e state, state_n;
  lane_cmd_t cmd;
  logic looking;

  // ==========================================================================
  // Aggressor
  // ==========================================================================

  // Aggressor of an add or a moved replace, held in its own unit
  order_id_t agg_id;
  order_id_t new_id;
  logic [SESSION_W-1:0] agg_session;
  logic agg_side;
  logic [LEVEL_W-1:0] agg_level;
  logic [CLIENT_ID_W-1:0] agg_client;
  logic [1:0] agg_tif;
  logic agg_post_only;
  logic agg_match;
  logic [LOCAL_INSTR_W-1:0] agg_instr;
  logic [INSTR_W-1:0] instrument;
  logic [PRICE_W-1:0] base;
  logic has_slot;
  logic [SLOT_W-1:0] agg_slot;
  logic [GEN_W-1:0] agg_gen;
  logic [QTY_W-1:0] remaining;
  logic replace_mode;
  logic stop;
  best_t best_own;
  logic [LEVEL_W-1:0] opp_level;
  logic crosses;
  logic real_cross;
  logic post_block;
  logic [QTY_W-1:0] rest_visible;
  logic [QTY_W-1:0] rest_hidden;
  logic [PRICE_W-1:0] rest_price;
  record_t new_record;
  logic slot_take;
  logic sweep_start;
  logic rest_load;
  level_t lv;
  level_t lv_held;
  logic lv_kept;

  // The level read data is valid only in the cycle after the read, so an
  // append held behind a tops step keeps it
  assign lv = lv_kept ? lv_held : own_ladder.read_entry;

  // Rest values, loaded in every decision cycle
  assign rest_load = go && (state inside {S_ADD_DECIDE, S_REMAINDER});

  function automatic logic better_or_equal(logic side, logic [LEVEL_W-1:0] a,
                                           logic [LEVEL_W-1:0] b);
    return (side == SIDE_BUY) ? (a >= b) : (a <= b);
  endfunction

  hsm_matcher_aggressor #(
      .LANE(LANE)
  ) u_aggressor (
      .clk          (clk),
      .cmd          (cmd),
      .look         (state == S_ADD_LOOK),
      .decide       (state == S_ADD_DECIDE),
      .slot_take    (slot_take),
      .sweep_start  (sweep_start),
      .sweeping     (state == S_SWEEP),
      .cancelling   (state == S_CANCEL),
      .rest_load    (rest_load),
      .rest_data    (state == S_REST_DATA),
      .rest_prev    (lv.tail),
      .agg_id       (agg_id),
      .new_id       (new_id),
      .agg_session  (agg_session),
      .agg_side     (agg_side),
      .agg_level    (agg_level),
      .agg_client   (agg_client),
      .agg_tif      (agg_tif),
      .agg_post_only(agg_post_only),
      .agg_match    (agg_match),
      .agg_instr    (agg_instr),
      .instrument   (instrument),
      .base         (base),
      .has_slot     (has_slot),
      .agg_slot     (agg_slot),
      .agg_gen      (agg_gen),
      .remaining    (remaining),
      .stop         (stop),
      .replace_mode (replace_mode),
      .best_own     (best_own),
      .opp_level    (opp_level),
      .crosses      (crosses),
      .real_cross   (real_cross),
      .post_block   (post_block),
      .rest_visible (rest_visible),
      .rest_hidden  (rest_hidden),
      .rest_price   (rest_price),
      .new_record   (new_record),
      .own_store    (own_store),
      .own_ladder   (own_ladder),
      .sweep        (sweep),
      .cancel       (cancel),
      .implied      (implied)
  );

  // ==========================================================================
  // Engine hand-off
  // ==========================================================================

  // Book writes of a command that runs beside a tops step
  logic hold;
  logic hold_next;
  logic take_ok;

  assign hold              = implied.tops_hold;
  assign hold_next         = implied.tops_hold_next;

  assign cancel.cmd        = cmd;
  assign cancel.go         = go && !hold_next;
  assign cancel.post_valid = post_valid;

  assign uncross.cmd       = cmd;
  assign uncross.go        = go;

  // ==========================================================================
  // Implied tops
  // ==========================================================================

  // A message that may have moved a best level of an instrument in a
  // relation ends with the tops step, once the trailing stage has written
  // and the implied unit has seen every change. A step that fetches owns the
  // book ports and the next command waits for its end. Any other step runs
  // beside the next command, whose book writes wait on tops_hold until the
  // step has read its sources, so the tops read the book as the message
  // left it. Its events wait in the event queue until the step has ended.
  logic touched, touched_n;
  logic touch;
  logic tops_due;
  logic defer;
  logic ending;
  logic cmd_related;
  logic order_related;
  logic any_related;
  logic tops_owns;
  logic tops_start;
  logic tops_state;
  logic new_best;
  logic quick_able;
  logic quick_able_n;
  logic quick_cancel;
  logic quick_late;

  assign tops_due = touched || touch || implied.dirty;
  assign defer = cmd.last && tops_due;
  assign tops_state = state inside {S_TOPS_WAIT, S_TOPS};
  assign new_best = !best_own.valid || better_or_equal(agg_side, agg_level, best_own.level);

  // A replace asks the implied lookup through the cancel engine, on the
  // instrument of the command, which the order must match
  assign implied.look_instr = cmd.local_instr;
  assign implied.look_side = looking ? cmd.side : cancel.look_side;
  assign cancel.look_valid = implied.look_valid;
  assign cancel.look_level = implied.look_level;
  assign implied.tops_start = tops_start;
  assign implied.tops_owns = tops_owns;
  assign implied.quick_instr = (state == S_CANCEL) ? cancel.move_instr : cmd.local_instr;

  // Quick step. A resting add that moved only the best level of its own
  // instrument, or a cancel that kept its best price, ends as without
  // relations. Its tops step reads the relations of its instrument on its
  // own, so the next command is taken before the implied unit has seen the
  // write, and its book writes wait on the holds of the unit.
  assign quick_able_n = (state == S_ADD_DECIDE) && cmd_related && agg_match && !crosses &&
      !replace_mode && (agg_tif == TIF_REST) && new_best && cmd.last && !touched;
  assign quick_cancel = cancel.done && cancel.trail_valid && (cmd.op == CMD_CANCEL) &&
      order_related && !cancel.trail.best_write && cmd.last && !touched;
  assign implied.quick_arm = step_mark || quick_late;
  assign implied.phase_instr = cmd.local_instr;
  assign implied.phase_open = (cmd.op != CMD_PHASE) || cmd.match;

  // ==========================================================================
  // Command engine
  // ==========================================================================

  always_comb begin
    state_n = state;
    slot_take = 1'b0;
    post_load = 1'b0;
    post_n = '0;

    emit = 1'b0;
    emit_evt = '0;
    finish = 1'b0;
    ending = 1'b0;
    touch = 1'b0;
    tops_defer = 1'b0;
    step_mark = 1'b0;
    post_step_n = 1'b0;
    in_ready = 1'b0;
    sweep_start = 1'b0;
    cancel.start_order = 1'b0;
    cancel.start_mass = 1'b0;
    uncross.start = 1'b0;
    implied.phase_write = 1'b0;

    own_store.read = 1'b0;
    own_store.read_slot = agg_slot;
    own_store.flag_read = 1'b0;
    own_store.flag_slot = agg_slot;
    own_store.write = 1'b0;
    own_store.write_slot = agg_slot;
    own_store.write_mask = SLICE_ALL;
    own_store.write_record = new_record;
    own_store.valid_set = 1'b0;
    own_store.valid_set_slot = agg_slot;
    own_store.valid_clear = 1'b0;
    own_store.valid_clear_slot = agg_slot;
    own_store.alloc_take = 1'b0;
    own_store.free_push = 1'b0;
    own_store.free_entry = '{slot: agg_slot, gen: agg_gen + 1'b1};
    own_store.transient_take = 1'b0;
    own_store.scan_read = 1'b0;
    own_store.scan_row = '0;
    own_store.quad_read = 1'b0;
    own_store.quad_base = '0;
    own_store.quad_mask = '0;

    own_ladder.read = 1'b0;
    own_ladder.read_occupied = 1'b0;
    own_ladder.read_instr = tops_owns ? implied.fetch_instr : agg_instr;
    own_ladder.read_side = tops_owns ? implied.fetch_side : agg_side;
    own_ladder.read_level = tops_owns ? implied.fetch_level : agg_level;
    own_ladder.write = 1'b0;
    own_ladder.write_instr = agg_instr;
    own_ladder.write_side = agg_side;
    own_ladder.write_level = agg_level;
    own_ladder.write_entry = '{agg_slot, agg_slot, TOTAL_W'(rest_visible), TOTAL_W'(rest_hidden)};
    own_ladder.quad_read = 1'b0;
    own_ladder.quad_mask = '0;
    own_ladder.quad_instr = agg_instr;
    own_ladder.quad_side = agg_side;
    own_ladder.quad_level = '{default: '0};
    own_ladder.row_read = 1'b0;
    own_ladder.row_instr = looking ? cmd.local_instr : agg_instr;
    own_ladder.row_side = looking ? cmd.side : agg_side;
    own_ladder.row_level = looking ? cmd.level : agg_level;
    own_ladder.bit_write = 1'b0;
    own_ladder.bit_value = 1'b1;
    own_ladder.bit_instr = agg_instr;
    own_ladder.bit_side = agg_side;
    own_ladder.bit_level = agg_level;
    own_ladder.best_instr = looking ? cmd.local_instr : tops_owns ? implied.fetch_instr : agg_instr;
    own_ladder.best_write = 1'b0;
    own_ladder.best_write_instr = agg_instr;
    own_ladder.best_write_side = agg_side;
    own_ladder.best_write_value = '{1'b1, agg_level};
    own_ladder.table_read = 1'b0;
    own_ladder.table_instr = agg_instr;

    case (state)

      // ----------------------------------------------------------------------
      // Add lookups, decision and rest
      // ----------------------------------------------------------------------

      // The aggressor registers load from the command and the best prices
      S_ADD_LOOK: begin
        own_ladder.row_read = 1'b1;
        state_n = S_ADD_DECIDE;
      end

      // The level read goes out before the slot decision, so its enable
      // depends on flops only. A reject or a wait for the free-slot queue
      // leaves the read unused. The occupancy bit is applied in the ladder,
      // beside the bank enables, because it arrives late.
      S_ADD_DECIDE: begin
        if (go && !(crosses && hold)) begin
          if (crosses) begin
            own_ladder.read = real_cross && (agg_tif != TIF_FOK) && !(!replace_mode && agg_post_only);
            own_ladder.read_side = !agg_side;
            own_ladder.read_level = opp_level;
          end else begin
            own_ladder.read_occupied = agg_tif == TIF_REST;
          end
          if (!replace_mode && agg_post_only && post_block) begin
            emit     = 1'b1;
            emit_evt = reject_event(cmd, RSN_POST_ONLY);
            ending   = 1'b1;
          end else if (!replace_mode && (agg_tif == TIF_REST) && own_store.alloc_none) begin
            emit     = 1'b1;
            emit_evt = reject_event(cmd, RSN_NO_FREE_SLOT);
            ending   = 1'b1;
          end else if (replace_mode || (agg_tif != TIF_REST) || own_store.alloc_valid) begin
            slot_take = !replace_mode;
            touch = cmd_related && agg_match && (crosses || ((agg_tif == TIF_REST) && new_best));
            if (!replace_mode && (agg_tif == TIF_REST)) begin
              own_store.alloc_take = 1'b1;
            end else if (!replace_mode) begin
              own_store.transient_take = 1'b1;
            end
            if (!replace_mode) begin
              emit = 1'b1;
              emit_evt = order_event(EVT_ACK, RSN_NONE, agg_side, instrument, agg_session, new_id,
                                     remaining, agg_client);
            end
            if (crosses) begin
              sweep_start = 1'b1;
              state_n     = S_SWEEP;
            end else if (agg_tif != TIF_REST) begin
              state_n = S_REMAINDER;
            end else if (own_ladder.row_occupied) begin
              state_n = S_REST_DATA;
            end else begin
              state_n = S_REST;
            end
          end
        end
      end

      // Rest at an empty level, or read the occupied one. The valid flag is
      // set ahead of the occupancy bit, so its row enables wait for no
      // ladder result. An occupied level sets it again with the record in
      // the next cycle, and no flag read comes in between.
      S_REST: begin
        if (go && !hold) begin
          own_ladder.read_occupied = 1'b1;
          own_store.valid_set      = 1'b1;
          if (own_ladder.row_occupied) begin
            state_n = S_REST_DATA;
          end else begin
            own_store.write      = 1'b1;
            own_ladder.write     = 1'b1;
            own_ladder.bit_write = 1'b1;
            if (!best_own.valid || !better_or_equal(agg_side, best_own.level, agg_level)) begin
              own_ladder.best_write = 1'b1;
            end
            emit = 1'b1;
            emit_evt = level_event(agg_side, instrument, rest_price, TOTAL_W'(rest_visible));
            ending = 1'b1;
          end
        end
      end

      // Append behind the old tail, whose link and level the trailing stage writes
      S_REST_DATA: begin
        own_store.write = !hold_next;
        own_store.valid_set = !hold_next;
        post_load = !hold_next;
        post_n.rec_write = 1'b1;
        post_n.rec_slot = lv.tail;
        post_n.rec_mask = SLICE_NEXT;
        post_n.rec.next = agg_slot;
        post_n.rec.instr = agg_instr;
        post_n.rec.side = agg_side;
        post_n.rec.level = agg_level;
        post_n.level_write = 1'b1;
        post_n.level_instr = agg_instr;
        post_n.level_side = agg_side;
        post_n.level_index = agg_level;
        post_n.level.head = lv.head;
        post_n.level.tail = agg_slot;
        post_n.level.visible = lv.visible;
        post_n.level.hidden = lv.hidden;
        post_n.visible_delta = TOTAL_W'(rest_visible);
        post_n.hidden_delta = TOTAL_W'(rest_hidden);
        post_n.sum_event = 1'b1;
        post_n.emit = 1'b1;
        post_n.evt = level_event(agg_side, instrument, base, '0);
        post_n.end_cmd = 1'b1;
        post_n.last = cmd.last && !tops_due;
        post_step_n = quick_able;
        if (!hold_next) begin
          state_n = (defer && !quick_able) ? S_TOPS_WAIT : S_IDLE;
        end
      end

      // Sweep engine owns the book ports until it is done, and the aggressor
      // takes back what is left
      S_SWEEP: begin
        if (sweep.done) begin
          if (sweep.refused || sweep.stopped || (sweep.remaining != '0)) begin
            state_n = S_REMAINDER;
          end else begin
            if (has_slot) begin
              own_store.free_push   = 1'b1;
              own_store.valid_clear = 1'b1;
            end
            ending = 1'b1;
          end
        end
      end

      S_REMAINDER: begin
        if (go) begin
          if (stop) begin
            emit = 1'b1;
            emit_evt = order_event(
              EVT_CANCELLED,
              CXL_STP_AGGRESSOR,
              agg_side,
              instrument,
              agg_session,
              agg_id,
              remaining,
              agg_client
            );
            if (has_slot) begin
              own_store.free_push   = 1'b1;
              own_store.valid_clear = 1'b1;
            end
            ending = 1'b1;
          end else if (agg_tif == TIF_REST) begin
            own_ladder.row_read = 1'b1;
            state_n             = S_REST;
          end else begin
            emit = 1'b1;
            emit_evt = order_event(
              EVT_CANCELLED,
              (agg_tif == TIF_FOK) ? CXL_FOK : CXL_IOC,
              agg_side,
              instrument,
              agg_session,
              agg_id,
              remaining,
              agg_client
            );
            ending = 1'b1;
          end
        end
      end

      // ----------------------------------------------------------------------
      // Cancel, replace and mass cancel
      // ----------------------------------------------------------------------

      // A replace that moves comes back here as an add of its own slot
      S_CANCEL: begin
        touch = (cancel.trail_valid && order_related) ||
            ((cmd.op == CMD_MASS_CANCEL) && any_related);
        post_load = cancel.trail_valid;
        post_n = cancel.trail;
        post_n.last = cancel.trail.last && !tops_due;
        post_step_n = quick_cancel;

        if (cancel.move) begin
          state_n = S_ADD_DECIDE;
        end else if (cancel.done) begin
          state_n = (defer && !quick_cancel) ? S_TOPS_WAIT : S_IDLE;
        end
      end

      // Uncross engine owns the book ports until it is done, and the
      // instrument is OPEN from then on
      S_UNCROSS: begin
        if (uncross.done) begin
          implied.phase_write = 1'b1;
          touch               = cmd_related;
          ending              = 1'b1;
        end
      end

      // Only instruments in a relation are sent a phase command. An end
      // without an event still pushes a marker, so it waits for go like an
      // event, or ends back to back would overrun the event reserve.
      S_END_ONLY: begin
        if (go && !post_valid && !hold) begin
          implied.phase_write = cmd.op == CMD_PHASE;
          touch               = cmd.op == CMD_PHASE;
          ending              = 1'b1;
        end
      end

      // ----------------------------------------------------------------------
      // Tops step
      // ----------------------------------------------------------------------

      // Decided once the implied unit has seen the trailing stage, and with
      // go for the end marker. A step waits for the one before it to end.
      S_TOPS_WAIT: begin
        if (go && !post_valid && book_settled) begin
          if (!implied.dirty) begin
            finish = 1'b1;
          end else if (!tops_behind) begin
            if (implied.tops_fetch) begin
              state_n = S_TOPS;
            end else begin
              tops_defer = 1'b1;
              finish     = 1'b1;
            end
          end
        end
      end

      // The implied unit starts in the first owned cycle and drives the
      // level reads, the best lookup and the events, which it emits only
      // with go
      S_TOPS: begin
        own_ladder.read = implied.fetch_read;
        emit            = implied.tops_emit;
        emit_evt        = implied.tops_evt;
        if (implied.tops_done) begin
          finish = 1'b1;
        end
      end

      default: begin
      end
    endcase

    // A command that ends its message hands over to the tops step when it
    // is due
    if (ending) begin
      if (defer && quick_able && (state == S_REST)) begin
        step_mark = 1'b1;
        finish    = 1'b1;
      end else if (defer) begin
        state_n = S_TOPS_WAIT;
      end else begin
        finish = 1'b1;
      end
    end

    touched_n = ((finish || (post_load && post_step_n)) && cmd.last) ? 1'b0 : (touched || touch);

    // Next command is taken as soon as the state machine is free. Only adds,
    // cancels and replaces, whose writes wait on hold, are taken while a
    // step is about to read or still reads.
    if (finish) begin
      state_n = S_IDLE;
    end
    // The end of a quick add at a new best takes nothing in its own cycle,
    // because an implied lookup in the next cycle would miss its best write
    // (CAND_LATENCY)
    take_ok = !step_mark && (!(hold || tops_defer || (post_load && post_step_n) || quick_late) ||
                             (in_cmd.op inside {CMD_ADD, CMD_CANCEL, CMD_REPLACE}));
    if ((state_n == S_IDLE) && in_valid && take_ok) begin
      in_ready = 1'b1;
      case (in_cmd.op)
        CMD_ADD: state_n = S_ADD_LOOK;
        CMD_CANCEL, CMD_REPLACE: begin
          cancel.start_order = 1'b1;
          state_n            = S_CANCEL;
        end
        CMD_MASS_CANCEL: begin
          cancel.start_mass = 1'b1;
          state_n           = S_CANCEL;
        end
        CMD_UNCROSS: begin
          uncross.start = 1'b1;
          state_n       = S_UNCROSS;
        end
        default: state_n = S_END_ONLY;
      endcase
    end
  end

  // ==========================================================================
  // Registers
  // ==========================================================================

  // The owner flags and the add lookup flag are flops of their own, away
  // from the state decode, because they select the book addresses
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      state        <= S_IDLE;
      looking      <= 1'b0;
      sweep_owns   <= 1'b0;
      cancel_owns  <= 1'b0;
      uncross_owns <= 1'b0;
      tops_owns    <= 1'b0;
      tops_start   <= 1'b0;
      touched      <= 1'b0;
      quick_able   <= 1'b0;
      quick_late   <= 1'b0;
      cmd_related  <= 1'b0;
      any_related  <= 1'b0;
    end else begin
      if (state != state_n) begin
        state <= state_n;
      end
      if (looking != (state_n == S_ADD_LOOK)) begin
        looking <= state_n == S_ADD_LOOK;
      end
      if (sweep_owns != (state_n == S_SWEEP)) begin
        sweep_owns <= state_n == S_SWEEP;
      end
      if (cancel_owns != (state_n == S_CANCEL)) begin
        cancel_owns <= state_n == S_CANCEL;
      end
      if (uncross_owns != (state_n == S_UNCROSS)) begin
        uncross_owns <= state_n == S_UNCROSS;
      end
      if (tops_owns != (state_n == S_TOPS)) begin
        tops_owns <= state_n == S_TOPS;
      end
      if (tops_start != (tops_defer || ((state_n == S_TOPS) && (state != S_TOPS)))) begin
        tops_start <= tops_defer || ((state_n == S_TOPS) && (state != S_TOPS));
      end
      if (touched != touched_n) begin
        touched <= touched_n;
      end
      if ((state inside {S_ADD_DECIDE, S_REMAINDER}) && (quick_able != quick_able_n)) begin
        quick_able <= quick_able_n;
      end
      if (quick_late != (post_load && post_step_n)) begin
        quick_late <= post_load && post_step_n;
      end
      if (cmd_related != implied.related[cmd.local_instr]) begin
        cmd_related <= implied.related[cmd.local_instr];
      end
      if (any_related != (implied.related != '0)) begin
        any_related <= implied.related != '0;
      end
    end
  end

  // Relation of the order of a cancel or replace, from the cycle after its
  // record capture
  always_ff @(posedge clk) begin
    if (state == S_CANCEL) begin
      order_related <= implied.related[cancel.move_instr];
    end
  end

  always_ff @(posedge clk) begin
    if (in_ready) begin
      cmd <= in_cmd;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      lv_kept <= 1'b0;
    end else if (lv_kept != ((state == S_REST_DATA) && hold_next)) begin
      lv_kept <= (state == S_REST_DATA) && hold_next;
    end
  end

  always_ff @(posedge clk) begin
    if ((state == S_REST_DATA) && hold_next && !lv_kept) begin
      lv_held <= own_ladder.read_entry;
    end
  end

  // The end of a command is not the end of its message when the tops step
  // follows
  assign cmd_last = cmd.last && (tops_state || !tops_due);

  // States that leave the write ports and the event path to the trailing stage
  assign quiet = (state inside {S_IDLE, S_ADD_LOOK, S_END_ONLY, S_TOPS_WAIT}) ||
      ((state == S_ADD_DECIDE) && replace_mode) || ((state == S_CANCEL) && cancel.quiet) ||
      ((state == S_UNCROSS) && uncross.quiet);

endmodule
