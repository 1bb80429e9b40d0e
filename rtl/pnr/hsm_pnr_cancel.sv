// ============================================================================
// hsm_pnr_cancel.sv : cancel engine with flat ports for layout
// ============================================================================

module hsm_pnr_cancel
  import hsm_pkg::*;
  import hsm_lane_pkg::*;
#(
    parameter int LANE       = 0,
    parameter int LANE_SLOTS = 4096
) (
    input logic clk,
    input logic rst_n,

    // Command and results
    input  logic                          start_order,
    input  logic                          start_mass,
    input  lane_cmd_t                     cmd,
    input  logic                          go,
    input  logic                          post_valid,
    output logic                          done,
    output logic                          finish,
    output logic                          quiet,
    output logic                          emit,
    output event_t                        evt,
    output logic                          trail_valid,
    output trail_t                        trail,
    output logic                          move,
    output logic      [    SESSION_W-1:0] move_session,
    output logic      [       FIRM_W-1:0] move_firm,
    output logic                          move_side,
    output logic      [        QTY_W-1:0] move_display,
    output logic      [LOCAL_INSTR_W-1:0] move_instr,
    output logic      [        GEN_W-1:0] move_gen,
    output best_t                         move_best_own,
    output best_t                         move_best_opp,
    output logic                          look_side,
    input  logic                          look_valid,
    input  logic      [      LEVEL_W-1:0] look_level,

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
    input  lane_instr_t                                  ladder_table_entry
);

  hsm_cancel_if port ();
  hsm_store_if store ();
  hsm_ladder_if ladder ();

  // Command and results
  assign port.start_order        = start_order;
  assign port.start_mass         = start_mass;
  assign port.cmd                = cmd;
  assign port.go                 = go;
  assign port.post_valid         = post_valid;
  assign done                    = port.done;
  assign finish                  = port.finish;
  assign quiet                   = port.quiet;
  assign emit                    = port.emit;
  assign evt                     = port.evt;
  assign trail_valid             = port.trail_valid;
  assign trail                   = port.trail;
  assign move                    = port.move;
  assign move_session            = port.move_session;
  assign move_firm               = port.move_firm;
  assign move_side               = port.move_side;
  assign move_display            = port.move_display;
  assign move_instr              = port.move_instr;
  assign move_gen                = port.move_gen;
  assign move_best_own           = port.move_best_own;
  assign move_best_opp           = port.move_best_opp;
  assign look_side               = port.look_side;
  assign port.look_valid         = look_valid;
  assign port.look_level         = look_level;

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

  // Quad reads
  for (genvar q = 0; q < 4; q++) begin : g_quad
    assign store.quad_records[q]  = store_quad_records[q];
    assign ladder_quad_level[q]   = ladder.quad_level[q];
    assign ladder.quad_entries[q] = ladder_quad_entries[q];
  end

  hsm_cancel #(
      .LANE      (LANE),
      .LANE_SLOTS(LANE_SLOTS)
  ) u_cancel (
      .clk   (clk),
      .rst_n (rst_n),
      .port  (port),
      .store (store),
      .ladder(ladder)
  );

endmodule
