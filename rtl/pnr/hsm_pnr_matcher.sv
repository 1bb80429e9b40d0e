// ============================================================================
// hsm_pnr_matcher.sv : lane command engine with flat ports for layout
// ============================================================================

module hsm_pnr_matcher
  import hsm_pkg::*;
  import hsm_lane_pkg::*;
#(
    parameter int LANE       = 0,
    parameter int LANE_SLOTS = 4096
) (
    input logic clk,
    input logic rst_n,

    // Commands and events
    input  logic      in_valid,
    output logic      in_ready,
    input  lane_cmd_t in_cmd,
    output logic      out_push,
    output event_t    out_evt,
    input  logic      out_room,
    output logic      quiet,

    // Best price forwarding
    output logic                      forward_best,
    output logic  [LOCAL_INSTR_W-1:0] forward_instr,
    output logic                      forward_side,
    output best_t                     forward_value,

    // Order store
    output logic                                 store_read,
    output logic        [            SLOT_W-1:0] store_read_slot,
    input  record_t                              store_read_record,
    output logic                                 store_flag_read,
    output logic        [            SLOT_W-1:0] store_flag_slot,
    input  logic                                 store_read_valid,
    output logic                                 store_write,
    output logic        [            SLOT_W-1:0] store_write_slot,
    output logic        [        REC_SLICES-1:0] store_write_mask,
    output record_t                              store_write_record,
    input  logic                                 store_write_room,
    output logic                                 store_valid_set,
    output logic        [            SLOT_W-1:0] store_valid_set_slot,
    output logic                                 store_valid_clear,
    output logic        [            SLOT_W-1:0] store_valid_clear_slot,
    input  logic                                 store_alloc_valid,
    input  logic                                 store_alloc_none,
    input  free_entry_t                          store_alloc_entry,
    output logic                                 store_alloc_take,
    output logic                                 store_free_push,
    output free_entry_t                          store_free_entry,
    output logic                                 store_scan_read,
    output logic        [SLOT_W-SCAN_BITS_W-1:0] store_scan_row,
    input  logic        [        SCAN_ROW_W-1:0] store_scan_bits,
    output logic                                 store_quad_read,
    output logic        [            SLOT_W-1:0] store_quad_base,
    output logic        [                   3:0] store_quad_mask,
    input  record_t     [                   3:0] store_quad_records,
    input  logic        [      SLOT_W+GEN_W-1:0] store_transient_count,
    output logic                                 store_transient_take,

    // Price ladder
    output logic                                         ladder_read,
    output logic                                         ladder_read_occupied,
    output logic        [LOCAL_INSTR_W-1:0]              ladder_read_instr,
    output logic                                         ladder_read_side,
    output logic        [      LEVEL_W-1:0]              ladder_read_level,
    input  level_t                                       ladder_read_entry,
    output logic                                         ladder_write,
    output logic        [LOCAL_INSTR_W-1:0]              ladder_write_instr,
    output logic                                         ladder_write_side,
    output logic        [      LEVEL_W-1:0]              ladder_write_level,
    output level_t                                       ladder_write_entry,
    input  logic                                         ladder_write_room,
    output logic                                         ladder_quad_read,
    output logic        [              3:0]              ladder_quad_mask,
    output logic        [LOCAL_INSTR_W-1:0]              ladder_quad_instr,
    output logic                                         ladder_quad_side,
    output logic        [              3:0][LEVEL_W-1:0] ladder_quad_level,
    input  level_t      [              3:0]              ladder_quad_entries,
    output logic                                         ladder_row_read,
    output logic        [LOCAL_INSTR_W-1:0]              ladder_row_instr,
    output logic                                         ladder_row_side,
    output logic        [      LEVEL_W-1:0]              ladder_row_level,
    input  logic                                         ladder_row_occupied,
    input  logic                                         ladder_row_found,
    input  logic        [      LEVEL_W-1:0]              ladder_row_found_level,
    input  logic        [   NUM_LEVELS-1:0]              ladder_row_bits,
    output logic                                         ladder_bit_write,
    output logic                                         ladder_bit_value,
    output logic        [LOCAL_INSTR_W-1:0]              ladder_bit_instr,
    output logic                                         ladder_bit_side,
    output logic        [      LEVEL_W-1:0]              ladder_bit_level,
    output logic        [LOCAL_INSTR_W-1:0]              ladder_best_instr,
    input  best_t                                        ladder_best_buy,
    input  best_t                                        ladder_best_sell,
    output logic                                         ladder_best_write,
    output logic        [LOCAL_INSTR_W-1:0]              ladder_best_write_instr,
    output logic                                         ladder_best_write_side,
    output best_t                                        ladder_best_write_value,
    output logic                                         ladder_table_read,
    output logic        [LOCAL_INSTR_W-1:0]              ladder_table_instr,
    input  lane_instr_t                                  ladder_table_entry,

    // Implied unit
    input  logic            [MAX_LANE_INSTR-1:0] implied_related,
    output logic                                 implied_phase_write,
    output logic            [ LOCAL_INSTR_W-1:0] implied_phase_instr,
    output logic                                 implied_phase_open,
    output logic            [ LOCAL_INSTR_W-1:0] implied_look_instr,
    output logic                                 implied_look_side,
    input  logic                                 implied_look_valid,
    input  logic            [       LEVEL_W-1:0] implied_look_level,
    output logic            [ LOCAL_INSTR_W-1:0] implied_cand_instr,
    output logic                                 implied_cand_side,
    input  logic                                 implied_cand_valid,
    input  logic            [       LEVEL_W-1:0] implied_cand_level,
    input  implied_source_t [               1:0] implied_cand_source,
    input  logic                                 implied_dirty,
    input  logic                                 implied_settled,
    output logic                                 implied_go,
    output logic                                 implied_tops_start,
    output logic                                 implied_tops_owns,
    input  logic                                 implied_tops_done,
    input  logic                                 implied_tops_fetch,
    input  logic                                 implied_tops_hold,
    input  logic                                 implied_tops_hold_next,
    output logic                                 implied_tops_owed,
    output logic                                 implied_quick_arm,
    output logic            [ LOCAL_INSTR_W-1:0] implied_quick_instr,
    input  logic                                 implied_tops_emit,
    input  event_t                               implied_tops_evt,
    input  logic                                 implied_fetch_read,
    input  logic            [ LOCAL_INSTR_W-1:0] implied_fetch_instr,
    input  logic                                 implied_fetch_side,
    input  logic            [       LEVEL_W-1:0] implied_fetch_level
);

  hsm_store_if store ();
  hsm_ladder_if ladder ();
  hsm_implied_if implied ();

  // Order store
  assign store_read              = store.read;
  assign store_read_slot         = store.read_slot;
  assign store.read_record       = store_read_record;
  assign store_flag_read         = store.flag_read;
  assign store_flag_slot         = store.flag_slot;
  assign store.read_valid        = store_read_valid;
  assign store_write             = store.write;
  assign store_write_slot        = store.write_slot;
  assign store_write_mask        = store.write_mask;
  assign store_write_record      = store.write_record;
  assign store.write_room        = store_write_room;
  assign store_valid_set         = store.valid_set;
  assign store_valid_set_slot    = store.valid_set_slot;
  assign store_valid_clear       = store.valid_clear;
  assign store_valid_clear_slot  = store.valid_clear_slot;
  assign store.alloc_valid       = store_alloc_valid;
  assign store.alloc_none        = store_alloc_none;
  assign store.alloc_entry       = store_alloc_entry;
  assign store_alloc_take        = store.alloc_take;
  assign store_free_push         = store.free_push;
  assign store_free_entry        = store.free_entry;
  assign store_scan_read         = store.scan_read;
  assign store_scan_row          = store.scan_row;
  assign store.scan_bits         = store_scan_bits;
  assign store_quad_read         = store.quad_read;
  assign store_quad_base         = store.quad_base;
  assign store_quad_mask         = store.quad_mask;
  assign store.transient_count   = store_transient_count;
  assign store_transient_take    = store.transient_take;

  // Price ladder
  assign ladder_read             = ladder.read;
  assign ladder_read_occupied    = ladder.read_occupied;
  assign ladder_read_instr       = ladder.read_instr;
  assign ladder_read_side        = ladder.read_side;
  assign ladder_read_level       = ladder.read_level;
  assign ladder.read_entry       = ladder_read_entry;
  assign ladder_write            = ladder.write;
  assign ladder_write_instr      = ladder.write_instr;
  assign ladder_write_side       = ladder.write_side;
  assign ladder_write_level      = ladder.write_level;
  assign ladder_write_entry      = ladder.write_entry;
  assign ladder.write_room       = ladder_write_room;
  assign ladder_quad_read        = ladder.quad_read;
  assign ladder_quad_mask        = ladder.quad_mask;
  assign ladder_quad_instr       = ladder.quad_instr;
  assign ladder_quad_side        = ladder.quad_side;
  assign ladder_row_read         = ladder.row_read;
  assign ladder_row_instr        = ladder.row_instr;
  assign ladder_row_side         = ladder.row_side;
  assign ladder_row_level        = ladder.row_level;
  assign ladder.row_occupied     = ladder_row_occupied;
  assign ladder.row_found        = ladder_row_found;
  assign ladder.row_found_level  = ladder_row_found_level;
  assign ladder.row_bits         = ladder_row_bits;
  assign ladder_bit_write        = ladder.bit_write;
  assign ladder_bit_value        = ladder.bit_value;
  assign ladder_bit_instr        = ladder.bit_instr;
  assign ladder_bit_side         = ladder.bit_side;
  assign ladder_bit_level        = ladder.bit_level;
  assign ladder_best_instr       = ladder.best_instr;
  assign ladder.best_buy         = ladder_best_buy;
  assign ladder.best_sell        = ladder_best_sell;
  assign ladder_best_write       = ladder.best_write;
  assign ladder_best_write_instr = ladder.best_write_instr;
  assign ladder_best_write_side  = ladder.best_write_side;
  assign ladder_best_write_value = ladder.best_write_value;
  assign ladder_table_read       = ladder.table_read;
  assign ladder_table_instr      = ladder.table_instr;
  assign ladder.table_entry      = ladder_table_entry;

  // Implied unit
  assign implied.related         = implied_related;
  assign implied_phase_write     = implied.phase_write;
  assign implied_phase_instr     = implied.phase_instr;
  assign implied_phase_open      = implied.phase_open;
  assign implied_look_instr      = implied.look_instr;
  assign implied_look_side       = implied.look_side;
  assign implied.look_valid      = implied_look_valid;
  assign implied.look_level      = implied_look_level;
  assign implied_cand_instr      = implied.cand_instr;
  assign implied_cand_side       = implied.cand_side;
  assign implied.cand_valid      = implied_cand_valid;
  assign implied.cand_level      = implied_cand_level;
  assign implied.dirty           = implied_dirty;
  assign implied.settled         = implied_settled;
  assign implied_go              = implied.go;
  assign implied_tops_start      = implied.tops_start;
  assign implied_tops_owns       = implied.tops_owns;
  assign implied.tops_done       = implied_tops_done;
  assign implied.tops_fetch      = implied_tops_fetch;
  assign implied.tops_hold       = implied_tops_hold;
  assign implied.tops_hold_next  = implied_tops_hold_next;
  assign implied_tops_owed       = implied.tops_owed;
  assign implied_quick_arm       = implied.quick_arm;
  assign implied_quick_instr     = implied.quick_instr;
  assign implied.tops_emit       = implied_tops_emit;
  assign implied.tops_evt        = implied_tops_evt;
  assign implied.fetch_read      = implied_fetch_read;
  assign implied.fetch_instr     = implied_fetch_instr;
  assign implied.fetch_side      = implied_fetch_side;
  assign implied.fetch_level     = implied_fetch_level;

  for (genvar s = 0; s < 2; s++) begin : g_source
    assign implied.cand_source[s] = implied_cand_source[s];
  end

  // Quad reads
  for (genvar q = 0; q < 4; q++) begin : g_quad
    assign store.quad_records[q]  = store_quad_records[q];
    assign ladder_quad_level[q]   = ladder.quad_level[q];
    assign ladder.quad_entries[q] = ladder_quad_entries[q];
  end

  hsm_matcher #(
      .LANE      (LANE),
      .LANE_SLOTS(LANE_SLOTS)
  ) u_matcher (
      .clk          (clk),
      .rst_n        (rst_n),
      .in_valid     (in_valid),
      .in_ready     (in_ready),
      .in_cmd       (in_cmd),
      .out_push     (out_push),
      .out_evt      (out_evt),
      .out_room     (out_room),
      .store        (store),
      .ladder       (ladder),
      .implied      (implied),
      .implied_cand (implied),
      .quiet        (quiet),
      .forward_best (forward_best),
      .forward_instr(forward_instr),
      .forward_side (forward_side),
      .forward_value(forward_value)
  );

endmodule
