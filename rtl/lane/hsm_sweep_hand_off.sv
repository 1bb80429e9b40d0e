// ============================================================================
// hsm_sweep_hand_off.sv : book ports of the real and implied sweep
// ============================================================================

module hsm_sweep_hand_off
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
    input  logic                 [LEVEL_W-1:0] cur_level,
    input  logic                 [ SLOT_W-1:0] cur_slot,
    input  level_t                             level,
    input  logic                 [  GEN_W-1:0] rec_gen,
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
           hsm_store_if.store                  real_store,
           hsm_ladder_if.ladder                real_ladder,
           hsm_store_if.matcher                store,
           hsm_ladder_if.matcher               ladder
);

  logic opp_side;
  logic record_owned;
  logic level_owned;

  assign opp_side = !sweep.side;

  // ==========================================================================
  // Implied fills
  // ==========================================================================

  hsm_store_if implied_store ();
  hsm_ladder_if implied_ladder ();

  assign implied_store.read_record = store.read_record;
  assign implied_store.read_valid = store.read_valid;
  assign implied_store.write_room = store.write_room;
  assign implied_store.alloc_valid = store.alloc_valid;
  assign implied_store.alloc_none = store.alloc_none;
  assign implied_store.alloc_entry = store.alloc_entry;
  assign implied_store.transient_count = store.transient_count;
  assign implied_store.scan_bits = store.scan_bits;
  assign implied_store.quad_records = store.quad_records;
  assign implied_ladder.read_entry = ladder.read_entry;
  assign implied_ladder.write_room = ladder.write_room;
  assign implied_ladder.quad_entries = ladder.quad_entries;
  assign implied_ladder.row_occupied = ladder.row_occupied;
  assign implied_ladder.row_found = ladder.row_found;
  assign implied_ladder.row_found_level = ladder.row_found_level;
  assign implied_ladder.row_bits = ladder.row_bits;
  assign implied_ladder.best_buy = ladder.best_buy;
  assign implied_ladder.best_sell = ladder.best_sell;
  assign implied_ladder.table_entry = ladder.table_entry;

  hsm_sweep_implied #(
      .LANE(LANE)
  ) u_implied (
      .clk           (clk),
      .rst_n         (rst_n),
      .go            (go),
      .arm           (arm),
      .start         (start),
      .owned         (owned),
      .remaining     (remaining),
      .bound_valid   (bound_valid),
      .bound_level   (bound_level),
      .ahead         (ahead),
      .done          (done),
      .remaining_load(remaining_load),
      .remaining_next(remaining_next),
      .stop_set      (stop_set),
      .emit          (emit),
      .evt           (evt),
      .head_read     (head_read),
      .sweep         (sweep),
      .implied       (implied),
      .store         (implied_store),
      .ladder        (implied_ladder)
  );

  // ==========================================================================
  // Book ports
  // ==========================================================================

  // The read that resumes the real sweep goes out in the last owned cycle
  assign record_owned = owned && !real_store.read;
  assign level_owned  = owned && !real_ladder.read;

  always_comb begin
    store.read              = real_store.read;
    store.read_slot         = real_store.read_slot;
    store.flag_read         = 1'b0;
    store.flag_slot         = cur_slot;
    store.write             = real_store.write;
    store.write_slot        = real_store.write_slot;
    store.write_mask        = real_store.write_mask;
    store.write_record      = real_store.write_record;
    store.valid_set         = 1'b0;
    store.valid_set_slot    = cur_slot;
    store.valid_clear       = real_store.valid_clear;
    store.valid_clear_slot  = cur_slot;
    store.alloc_take        = 1'b0;
    store.free_push         = real_store.free_push;
    store.free_entry        = '{slot: cur_slot, gen: rec_gen + 1'b1};
    store.transient_take    = 1'b0;
    store.scan_read         = 1'b0;
    store.scan_row          = '0;

    ladder.read             = real_ladder.read;
    ladder.read_occupied    = 1'b0;
    ladder.read_instr       = sweep.instr;
    ladder.read_side        = opp_side;
    ladder.read_level       = real_ladder.read_level;
    ladder.write            = real_ladder.write;
    ladder.write_instr      = sweep.instr;
    ladder.write_side       = opp_side;
    ladder.write_level      = cur_level;
    ladder.write_entry      = level;
    ladder.quad_read        = real_ladder.quad_read;
    ladder.quad_mask        = real_ladder.quad_mask;
    ladder.quad_instr       = sweep.instr;
    ladder.quad_side        = opp_side;
    ladder.quad_level       = real_ladder.quad_level;
    ladder.row_read         = real_ladder.row_read;
    ladder.row_instr        = sweep.instr;
    ladder.row_side         = opp_side;
    ladder.row_level        = cur_level;
    ladder.bit_write        = real_ladder.bit_write;
    ladder.bit_value        = 1'b0;
    ladder.bit_instr        = sweep.instr;
    ladder.bit_side         = opp_side;
    ladder.bit_level        = cur_level;
    ladder.best_instr       = sweep.instr;
    ladder.best_write       = real_ladder.best_write;
    ladder.best_write_instr = sweep.instr;
    ladder.best_write_side  = opp_side;
    ladder.best_write_value = real_ladder.best_write_value;
    ladder.table_read       = 1'b0;
    ladder.table_instr      = sweep.instr;

    if (record_owned) begin
      store.read      = implied_store.read;
      store.read_slot = implied_store.read_slot;
    end

    if (level_owned) begin
      ladder.read       = implied_ladder.read;
      ladder.read_instr = implied_ladder.read_instr;
      ladder.read_side  = implied_ladder.read_side;
      ladder.read_level = implied_ladder.read_level;
    end

    if (owned) begin
      store.write             = implied_store.write;
      store.write_slot        = implied_store.write_slot;
      store.write_mask        = implied_store.write_mask;
      store.write_record      = implied_store.write_record;
      store.valid_clear       = implied_store.valid_clear;
      store.valid_clear_slot  = implied_store.valid_clear_slot;
      store.free_push         = implied_store.free_push;
      store.free_entry        = implied_store.free_entry;
      ladder.write            = implied_ladder.write;
      ladder.write_instr      = implied_ladder.write_instr;
      ladder.write_side       = implied_ladder.write_side;
      ladder.write_level      = implied_ladder.write_level;
      ladder.write_entry      = implied_ladder.write_entry;
      ladder.row_read         = implied_ladder.row_read;
      ladder.row_instr        = implied_ladder.row_instr;
      ladder.row_side         = implied_ladder.row_side;
      ladder.row_level        = implied_ladder.row_level;
      ladder.bit_write        = implied_ladder.bit_write;
      ladder.bit_value        = implied_ladder.bit_value;
      ladder.bit_instr        = implied_ladder.bit_instr;
      ladder.bit_side         = implied_ladder.bit_side;
      ladder.bit_level        = implied_ladder.bit_level;
      ladder.best_write       = implied_ladder.best_write;
      ladder.best_write_instr = implied_ladder.best_write_instr;
      ladder.best_write_side  = implied_ladder.best_write_side;
      ladder.best_write_value = implied_ladder.best_write_value;
    end
  end

endmodule
