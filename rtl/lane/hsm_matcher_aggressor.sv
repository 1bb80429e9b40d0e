// ============================================================================
// hsm_matcher_aggressor.sv : aggressor registers and sweep request
// ============================================================================

module hsm_matcher_aggressor
  import hsm_pkg::*;
  import hsm_lane_pkg::*;
#(
    parameter int LANE = 0
) (
    input  logic                                      clk,
    // Only the order fields of the command are taken
    /* verilator lint_off UNUSEDSIGNAL */
    input  lane_cmd_t                                 cmd,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                                      look,
    input  logic                                      decide,
    input  logic                                      slot_take,
    input  logic                                      sweep_start,
    input  logic                                      sweeping,
    input  logic                                      cancelling,
    input  logic                                      rest_load,
    input  logic                                      rest_data,
    input  logic                  [       SLOT_W-1:0] rest_prev,
    output order_id_t                                 agg_id,
    output order_id_t                                 new_id,
    output logic                  [    SESSION_W-1:0] agg_session,
    output logic                                      agg_side,
    output logic                  [      LEVEL_W-1:0] agg_level,
    output logic                  [  CLIENT_ID_W-1:0] agg_client,
    output logic                  [              1:0] agg_tif,
    output logic                                      agg_post_only,
    output logic                                      agg_match,
    output logic                  [LOCAL_INSTR_W-1:0] agg_instr,
    output logic                  [      INSTR_W-1:0] instrument,
    output logic                  [      PRICE_W-1:0] base,
    output logic                                      has_slot,
    output logic                  [       SLOT_W-1:0] agg_slot,
    output logic                  [        GEN_W-1:0] agg_gen,
    output logic                  [        QTY_W-1:0] remaining,
    output logic                                      stop,
    output logic                                      replace_mode,
    output best_t                                     best_own,
    output logic                  [      LEVEL_W-1:0] opp_level,
    output logic                                      crosses,
    output logic                                      real_cross,
    output logic                                      post_block,
    output logic                  [        QTY_W-1:0] rest_visible,
    output logic                  [        QTY_W-1:0] rest_hidden,
    output logic                  [      PRICE_W-1:0] rest_price,
    output record_t                                   new_record,
           hsm_store_if.matcher                       own_store,
           hsm_ladder_if.matcher                      own_ladder,
           hsm_sweep_if.matcher                       sweep,
           hsm_cancel_if.matcher                      cancel,
           hsm_implied_if.matcher                     implied
);

  localparam logic [LANE_W-1:0] LANE_ID = LANE_W'(LANE);

  // ==========================================================================
  // Registers
  // ==========================================================================

  order_id_t agg_id_n;
  logic [SESSION_W-1:0] agg_session_n;
  logic [FIRM_W-1:0] agg_firm, agg_firm_n;
  logic agg_side_n;
  logic [LEVEL_W-1:0] agg_level_n;
  logic [QTY_W-1:0] agg_display, agg_display_n;
  logic [CLIENT_ID_W-1:0] agg_client_n;
  logic [1:0] agg_tif_n;
  logic [1:0] agg_stp, agg_stp_n;
  logic agg_post_only_n;
  logic agg_match_n;
  logic [LOCAL_INSTR_W-1:0] agg_instr_n;
  logic [INSTR_W-1:0] instrument_n;
  logic [PRICE_W-1:0] base_n;
  logic has_slot_n;
  logic [SLOT_W-1:0] agg_slot_n;
  logic [GEN_W-1:0] agg_gen_n;
  logic [QTY_W-1:0] remaining_n;
  logic replace_mode_n;
  logic stop_n;
  best_t best_own_n;
  best_t best_opp_n;
  logic crosses_n;
  logic real_cross_n;
  logic post_block_n;

  // Load enables
  logic move;
  logic agg_load;
  logic slot_load;
  logic remaining_load;

  assign move           = cancelling && cancel.move;
  assign agg_load       = look || move;
  assign slot_load      = slot_take || move;
  assign remaining_load = look || move || (sweeping && sweep.done);

  // ==========================================================================
  // Next values
  // ==========================================================================

  // A replace that moves loads the order it moves, an add the command
  always_comb begin
    agg_level_n     = cmd.level;
    agg_client_n    = cmd.client_id;
    agg_stp_n       = cmd.stp;
    agg_post_only_n = cmd.post_only;
    agg_match_n     = cmd.match;
    instrument_n    = cmd.instrument;
    base_n          = cmd.base;
    if (move) begin
      agg_session_n = cancel.move_session;
      agg_firm_n = cancel.move_firm;
      agg_side_n = cancel.move_side;
      agg_display_n = cancel.move_display;
      agg_tif_n = TIF_REST;
      agg_instr_n = cancel.move_instr;
      replace_mode_n = 1'b1;
      best_own_n = cancel.move_best_own;
      best_opp_n = cancel.move_best_opp;
      real_cross_n = cmd.match && cancel.move_best_opp.valid &&
          reaches(cancel.move_side, cmd.level, cancel.move_best_opp.level);
      crosses_n = real_cross_n || (cmd.match && implied.look_valid &&
                                   reaches(cancel.move_side, cmd.level, implied.look_level));
      post_block_n = crosses_n;
    end else begin
      agg_session_n = cmd.session;
      agg_firm_n = cmd.firm;
      agg_side_n = cmd.side;
      agg_display_n = cmd.display;
      agg_tif_n = cmd.tif;
      agg_instr_n = cmd.local_instr;
      replace_mode_n = 1'b0;
      best_own_n = (cmd.side == SIDE_BUY) ? own_ladder.best_buy : own_ladder.best_sell;
      best_opp_n = (cmd.side == SIDE_BUY) ? own_ladder.best_sell : own_ladder.best_buy;
      real_cross_n = cmd.match && best_opp_n.valid &&
          reaches(cmd.side, cmd.level, best_opp_n.level);
      post_block_n = real_cross_n ||
          (cmd.match && implied.look_valid && reaches(cmd.side, cmd.level, implied.look_level));
      crosses_n = (cmd.tif == TIF_FOK) ? real_cross_n : post_block_n;
    end
  end

  // Order ID of an accepted add, a slot for a resting order and a transient
  // number for the others
  always_comb begin
    if (agg_tif == TIF_REST) begin
      new_id = '{1'b0, LANE_ID, own_store.alloc_entry.slot, own_store.alloc_entry.gen};
    end else begin
      new_id = {1'b1, LANE_ID, own_store.transient_count};
    end
  end

  always_comb begin
    agg_id_n   = new_id;
    has_slot_n = agg_tif == TIF_REST;
    agg_slot_n = agg_slot;
    agg_gen_n  = agg_gen;
    if (move) begin
      agg_id_n   = cmd.order_id;
      has_slot_n = 1'b1;
      agg_slot_n = cmd.order_id.slot;
      agg_gen_n  = cancel.move_gen;
    end else if (agg_tif == TIF_REST) begin
      agg_slot_n = own_store.alloc_entry.slot;
      agg_gen_n  = own_store.alloc_entry.gen;
    end
  end

  // The sweep hands back what is left of the aggressor
  always_comb begin
    if (sweeping) begin
      remaining_n = sweep.remaining;
      stop_n      = sweep.stopped;
    end else begin
      remaining_n = cmd.quantity;
      stop_n      = 1'b0;
    end
  end

  // ==========================================================================
  // Sweep request
  // ==========================================================================

  assign sweep.arm         = decide;
  assign sweep.start       = sweep_start;
  assign sweep.fok         = agg_tif == TIF_FOK;
  assign sweep.real_cross  = real_cross;
  assign sweep.instr       = agg_instr;
  assign sweep.side        = agg_side;
  assign sweep.limit       = agg_level;
  assign sweep.first_level = opp_level;
  assign sweep.quantity    = remaining;
  assign sweep.stp         = agg_stp;
  assign sweep.firm        = agg_firm;
  assign sweep.session     = agg_session;
  assign sweep.order_id    = agg_id;
  assign sweep.client_id   = agg_client;
  assign sweep.instrument  = instrument;
  assign sweep.base        = base;

  // ==========================================================================
  // Rest values
  // ==========================================================================

  // The resting part and price are formed in the decision cycle, which
  // every rest passes through, and held for the rest cycles
  always_ff @(posedge clk) begin
    if (rest_load) begin
      rest_visible <= (agg_display != '0) ? min_qty(agg_display, remaining) : remaining;
      rest_hidden  <= ((agg_display != '0) && (agg_display < remaining)) ?
          remaining - agg_display : '0;
      rest_price <= base + PRICE_W'(agg_level);
    end
  end

  // Record of a resting aggressor, appended at the tail of its level
  always_comb begin
    new_record         = '0;
    new_record.gen     = agg_gen;
    new_record.prev    = rest_data ? rest_prev : agg_slot;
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
  // Aggressor registers
  // ==========================================================================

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
      opp_level     <= best_opp_n.level;
      crosses       <= crosses_n;
      real_cross    <= real_cross_n;
      post_block    <= post_block_n;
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

endmodule
