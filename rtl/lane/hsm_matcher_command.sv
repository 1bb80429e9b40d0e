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
           hsm_uncross_if.matcher uncross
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
    S_END_ONLY
  } state_e;

  localparam logic [LANE_W-1:0] LANE_ID = LANE_W'(LANE);

  state_e state, state_n;
  lane_cmd_t cmd;
  logic looking;

  // ==========================================================================
  // Aggressor
  // ==========================================================================

  // Aggressor of an add or a moved replace
  order_id_t agg_id, agg_id_n;
  logic [SESSION_W-1:0] agg_session, agg_session_n;
  logic [FIRM_W-1:0] agg_firm, agg_firm_n;
  logic agg_side, agg_side_n;
  logic [LEVEL_W-1:0] agg_level, agg_level_n;
  logic [QTY_W-1:0] agg_display, agg_display_n;
  logic [CLIENT_ID_W-1:0] agg_client, agg_client_n;
  logic [1:0] agg_tif, agg_tif_n;
  logic [1:0] agg_stp, agg_stp_n;
  logic agg_post_only, agg_post_only_n;
  logic agg_match, agg_match_n;
  logic [LOCAL_INSTR_W-1:0] agg_instr, agg_instr_n;
  logic [INSTR_W-1:0] instrument, instrument_n;
  logic [PRICE_W-1:0] base, base_n;
  logic has_slot, has_slot_n;
  logic [SLOT_W-1:0] agg_slot, agg_slot_n;
  logic [GEN_W-1:0] agg_gen, agg_gen_n;
  logic [QTY_W-1:0] remaining, remaining_n;
  logic replace_mode, replace_mode_n;
  logic stop, stop_n;
  best_t best_own, best_own_n;
  best_t best_opp, best_opp_n;
  logic crosses, crosses_n;

  // Load enables of the aggressor registers
  logic agg_load;
  logic slot_load;
  logic remaining_load;

  // ==========================================================================
  // Rest values
  // ==========================================================================

  logic [QTY_W-1:0] rest_visible;
  logic [QTY_W-1:0] rest_hidden;
  logic [PRICE_W-1:0] rest_price;
  logic rest_load;
  record_t new_record;
  level_t lv;

  assign lv = own_ladder.read_entry;

  // The resting part and price are formed in the decision cycle, which
  // every rest passes through, and held for the rest cycles
  assign rest_load = go && (state inside {S_ADD_DECIDE, S_REMAINDER});

  always_ff @(posedge clk) begin
    if (rest_load) begin
      rest_visible <= (agg_display != '0) ? min_qty(agg_display, remaining) : remaining;
      rest_hidden  <= ((agg_display != '0) && (agg_display < remaining)) ?
          remaining - agg_display : '0;
      rest_price <= base + PRICE_W'(agg_level);
    end
  end

  function automatic logic better_or_equal(logic side, logic [LEVEL_W-1:0] a,
                                           logic [LEVEL_W-1:0] b);
    return (side == SIDE_BUY) ? (a >= b) : (a <= b);
  endfunction

  // Record of a resting aggressor, appended at the tail of its level
  always_comb begin
    new_record         = '0;
    new_record.gen     = agg_gen;
    new_record.prev    = (state == S_REST_DATA) ? lv.tail : agg_slot;
    new_record.next    = agg_slot;
    new_record.instr   = agg_instr;
    new_record.side    = agg_side;
    new_record.level   = agg_level;
    new_record.session = agg_session;
    new_record.firm    = agg_firm;
    new_record.open    = remaining;
    new_record.visible = rest_visible;
    new_record.display = agg_display;
  end

  // ==========================================================================
  // Engine hand-off
  // ==========================================================================

  logic sweep_start;

  assign sweep.arm         = state == S_ADD_DECIDE;
  assign sweep.start       = sweep_start;
  assign sweep.fok         = agg_tif == TIF_FOK;
  assign sweep.instr       = agg_instr;
  assign sweep.side        = agg_side;
  assign sweep.limit       = agg_level;
  assign sweep.first_level = best_opp.level;
  assign sweep.quantity    = remaining;
  assign sweep.stp         = agg_stp;
  assign sweep.firm        = agg_firm;
  assign sweep.session     = agg_session;
  assign sweep.order_id    = agg_id;
  assign sweep.client_id   = agg_client;
  assign sweep.instrument  = instrument;
  assign sweep.base        = base;

  assign cancel.cmd        = cmd;
  assign cancel.go         = go;
  assign cancel.post_valid = post_valid;

  assign uncross.cmd       = cmd;
  assign uncross.go        = go;

  // ==========================================================================
  // Command engine
  // ==========================================================================

  always_comb begin
    state_n = state;
    agg_id_n = agg_id;
    agg_session_n = agg_session;
    agg_firm_n = agg_firm;
    agg_side_n = agg_side;
    agg_level_n = agg_level;
    agg_display_n = agg_display;
    agg_client_n = agg_client;
    agg_tif_n = agg_tif;
    agg_stp_n = agg_stp;
    agg_post_only_n = agg_post_only;
    agg_match_n = agg_match;
    agg_instr_n = agg_instr;
    instrument_n = instrument;
    base_n = base;
    has_slot_n = has_slot;
    agg_slot_n = agg_slot;
    agg_gen_n = agg_gen;
    remaining_n = remaining;
    replace_mode_n = replace_mode;
    stop_n = stop;
    best_own_n = best_own;
    best_opp_n = best_opp;
    crosses_n = crosses;
    agg_load = 1'b0;
    slot_load = 1'b0;
    remaining_load = 1'b0;
    post_load = 1'b0;
    post_n = '0;

    emit = 1'b0;
    emit_evt = '0;
    finish = 1'b0;
    in_ready = 1'b0;
    sweep_start = 1'b0;
    cancel.start_order = 1'b0;
    cancel.start_mass = 1'b0;
    uncross.start = 1'b0;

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
    own_ladder.read_instr = agg_instr;
    own_ladder.read_side = agg_side;
    own_ladder.read_level = agg_level;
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
    own_ladder.best_instr = looking ? cmd.local_instr : agg_instr;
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

      S_ADD_LOOK: begin
        own_ladder.row_read = 1'b1;
        best_own_n = (cmd.side == SIDE_BUY) ? own_ladder.best_buy : own_ladder.best_sell;
        best_opp_n = (cmd.side == SIDE_BUY) ? own_ladder.best_sell : own_ladder.best_buy;
        crosses_n = cmd.match && best_opp_n.valid && reaches(cmd.side, cmd.level, best_opp_n.level);
        agg_session_n = cmd.session;
        agg_firm_n = cmd.firm;
        agg_side_n = cmd.side;
        agg_level_n = cmd.level;
        agg_display_n = cmd.display;
        agg_client_n = cmd.client_id;
        agg_tif_n = cmd.tif;
        agg_stp_n = cmd.stp;
        agg_post_only_n = cmd.post_only;
        agg_match_n = cmd.match;
        agg_instr_n = cmd.local_instr;
        instrument_n = cmd.instrument;
        base_n = cmd.base;
        remaining_n = cmd.quantity;
        replace_mode_n = 1'b0;
        stop_n = 1'b0;
        agg_load = 1'b1;
        remaining_load = 1'b1;
        state_n = S_ADD_DECIDE;
      end

      // The level read goes out before the slot decision, so its enable
      // depends on flops only. A reject or a wait for the free-slot queue
      // leaves the read unused. The occupancy bit is applied in the ladder,
      // beside the bank enables, because it arrives late.
      S_ADD_DECIDE: begin
        if (go) begin
          if (crosses) begin
            own_ladder.read = (agg_tif != TIF_FOK) && !(!replace_mode && agg_post_only);
            own_ladder.read_side = !agg_side;
            own_ladder.read_level = best_opp.level;
          end else begin
            own_ladder.read_occupied = agg_tif == TIF_REST;
          end
          if (!replace_mode && agg_post_only && crosses) begin
            emit     = 1'b1;
            emit_evt = reject_event(cmd, RSN_POST_ONLY);
            finish   = 1'b1;
          end else if (!replace_mode && (agg_tif == TIF_REST) && own_store.alloc_none) begin
            emit     = 1'b1;
            emit_evt = reject_event(cmd, RSN_NO_FREE_SLOT);
            finish   = 1'b1;
          end else if (replace_mode || (agg_tif != TIF_REST) || own_store.alloc_valid) begin
            slot_load = !replace_mode;
            if (!replace_mode && (agg_tif == TIF_REST)) begin
              own_store.alloc_take = 1'b1;
              has_slot_n = 1'b1;
              agg_slot_n = own_store.alloc_entry.slot;
              agg_gen_n = own_store.alloc_entry.gen;
              agg_id_n = '{1'b0, LANE_ID, own_store.alloc_entry.slot, own_store.alloc_entry.gen};
            end else if (!replace_mode) begin
              own_store.transient_take = 1'b1;
              has_slot_n               = 1'b0;
              agg_id_n                 = {1'b1, LANE_ID, own_store.transient_count};
            end
            if (!replace_mode) begin
              emit = 1'b1;
              emit_evt = order_event(
                EVT_ACK,
                RSN_NONE,
                agg_side,
                instrument,
                agg_session,
                agg_id_n,
                remaining,
                agg_client
              );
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
        if (go) begin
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
            finish = 1'b1;
          end
        end
      end

      // Append behind the old tail, whose link and level the trailing stage writes
      S_REST_DATA: begin
        own_store.write = 1'b1;
        own_store.valid_set = 1'b1;
        post_load = 1'b1;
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
        post_n.last = cmd.last;
        state_n = S_IDLE;
      end

      // Sweep engine owns the book ports until it is done
      S_SWEEP: begin
        if (sweep.done) begin
          remaining_n    = sweep.remaining;
          stop_n         = sweep.stopped;
          remaining_load = 1'b1;
          if (sweep.refused || sweep.stopped || (sweep.remaining != '0)) begin
            state_n = S_REMAINDER;
          end else begin
            if (has_slot) begin
              own_store.free_push   = 1'b1;
              own_store.valid_clear = 1'b1;
            end
            finish = 1'b1;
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
            finish = 1'b1;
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
            finish = 1'b1;
          end
        end
      end

      // ----------------------------------------------------------------------
      // Cancel, replace and mass cancel
      // ----------------------------------------------------------------------

      // A replace that moves comes back here as an add of its own slot
      S_CANCEL: begin
        post_load = cancel.trail_valid;
        post_n    = cancel.trail;
        if (cancel.move) begin
          agg_id_n = cmd.order_id;
          agg_session_n = cancel.move_session;
          agg_firm_n = cancel.move_firm;
          agg_side_n = cancel.move_side;
          agg_level_n = cmd.level;
          agg_display_n = cancel.move_display;
          agg_client_n = cmd.client_id;
          agg_tif_n = TIF_REST;
          agg_stp_n = cmd.stp;
          agg_post_only_n = cmd.post_only;
          agg_match_n = cmd.match;
          agg_instr_n = cancel.move_instr;
          instrument_n = cmd.instrument;
          base_n = cmd.base;
          has_slot_n = 1'b1;
          agg_slot_n = cmd.order_id.slot;
          agg_gen_n = cancel.move_gen;
          remaining_n = cmd.quantity;
          replace_mode_n = 1'b1;
          stop_n = 1'b0;
          best_own_n = cancel.move_best_own;
          best_opp_n = cancel.move_best_opp;
          crosses_n = cmd.match && cancel.move_best_opp.valid &&
              reaches(cancel.move_side, cmd.level, cancel.move_best_opp.level);
          agg_load = 1'b1;
          slot_load = 1'b1;
          remaining_load = 1'b1;
          state_n = S_ADD_DECIDE;
        end else if (cancel.done) begin
          state_n = S_IDLE;
        end
      end

      // Uncross engine owns the book ports until it is done
      S_UNCROSS: begin
        if (uncross.done) begin
          finish = 1'b1;
        end
      end

      S_END_ONLY: begin
        if (!post_valid) begin
          finish = 1'b1;
        end
      end

      default: begin
      end
    endcase

    // Next command is taken as soon as the state machine is free
    if (finish) begin
      state_n = S_IDLE;
    end
    if ((state_n == S_IDLE) && in_valid) begin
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
    end
  end

  always_ff @(posedge clk) begin
    if (in_ready) begin
      cmd <= in_cmd;
    end
  end

  assign cmd_last = cmd.last;

  // Aggressor registers
  always_ff @(posedge clk) begin
    if (agg_load) begin
      agg_session   <= agg_session_n;
      agg_firm      <= agg_firm_n;
      agg_side      <= agg_side_n;
      agg_level     <= agg_level_n;
      agg_display   <= agg_display_n;
      agg_client    <= agg_client_n;
      agg_tif       <= agg_tif_n;
      agg_stp       <= agg_stp_n;
      agg_post_only <= agg_post_only_n;
      agg_match     <= agg_match_n;
      agg_instr     <= agg_instr_n;
      instrument    <= instrument_n;
      base          <= base_n;
      replace_mode  <= replace_mode_n;
      best_own      <= best_own_n;
      best_opp      <= best_opp_n;
      crosses       <= crosses_n;
    end
  end

  always_ff @(posedge clk) begin
    if (slot_load) begin
      agg_id   <= agg_id_n;
      has_slot <= has_slot_n;
      agg_slot <= agg_slot_n;
      agg_gen  <= agg_gen_n;
    end
  end

  always_ff @(posedge clk) begin
    if (remaining_load) begin
      remaining <= remaining_n;
      stop      <= stop_n;
    end
  end

  // States that leave the write ports and the event path to the trailing stage
  assign quiet = (state inside {S_IDLE, S_ADD_LOOK, S_END_ONLY}) ||
      ((state == S_ADD_DECIDE) && replace_mode) || ((state == S_CANCEL) && cancel.quiet) ||
      ((state == S_UNCROSS) && uncross.quiet);

endmodule
