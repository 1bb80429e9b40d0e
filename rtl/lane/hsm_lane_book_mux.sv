// ============================================================================
// hsm_lane_book_mux.sv : book port sharing of the lane engines
// ============================================================================

// Trailing-stage writes go out beside the requests of the engines, because
// they run only in cycles where no engine writes.
module hsm_lane_book_mux
  import hsm_pkg::*;
  import hsm_lane_pkg::*;
(
    input logic                 sweep_owns,
    input logic                 cancel_owns,
    input logic                 uncross_owns,
    input logic                 level_head_read,
    input logic                 post_valid,
    // The event fields of the request are used by the matcher
    /* verilator lint_off UNUSEDSIGNAL */
    input trail_t               post,
    /* verilator lint_on UNUSEDSIGNAL */
          hsm_store_if.matcher  main_store,
          hsm_ladder_if.matcher main_ladder,
          hsm_store_if.store    own_store,
          hsm_ladder_if.ladder  own_ladder,
          hsm_store_if.store    sweep_store,
          hsm_ladder_if.ladder  sweep_ladder,
          hsm_store_if.store    cancel_store,
          hsm_ladder_if.ladder  cancel_ladder,
          hsm_store_if.store    uncross_store,
          hsm_ladder_if.ladder  uncross_ladder
);

  // ==========================================================================
  // Results to every engine
  // ==========================================================================

  assign own_store.read_record          = main_store.read_record;
  assign own_store.read_valid           = main_store.read_valid;
  assign own_store.write_room           = main_store.write_room;
  assign own_store.alloc_valid          = main_store.alloc_valid;
  assign own_store.alloc_none           = main_store.alloc_none;
  assign own_store.alloc_entry          = main_store.alloc_entry;
  assign own_store.transient_count      = main_store.transient_count;
  assign own_store.scan_bits            = main_store.scan_bits;
  assign own_store.quad_records         = main_store.quad_records;
  assign sweep_store.read_record        = main_store.read_record;
  assign sweep_store.read_valid         = main_store.read_valid;
  assign sweep_store.write_room         = main_store.write_room;
  assign sweep_store.alloc_valid        = main_store.alloc_valid;
  assign sweep_store.alloc_none         = main_store.alloc_none;
  assign sweep_store.alloc_entry        = main_store.alloc_entry;
  assign sweep_store.transient_count    = main_store.transient_count;
  assign sweep_store.scan_bits          = main_store.scan_bits;
  assign sweep_store.quad_records       = main_store.quad_records;
  assign cancel_store.read_record       = main_store.read_record;
  assign cancel_store.read_valid        = main_store.read_valid;
  assign cancel_store.write_room        = main_store.write_room;
  assign cancel_store.alloc_valid       = main_store.alloc_valid;
  assign cancel_store.alloc_none        = main_store.alloc_none;
  assign cancel_store.alloc_entry       = main_store.alloc_entry;
  assign cancel_store.transient_count   = main_store.transient_count;
  assign cancel_store.scan_bits         = main_store.scan_bits;
  assign cancel_store.quad_records      = main_store.quad_records;
  assign uncross_store.read_record      = main_store.read_record;
  assign uncross_store.read_valid       = main_store.read_valid;
  assign uncross_store.write_room       = main_store.write_room;
  assign uncross_store.alloc_valid      = main_store.alloc_valid;
  assign uncross_store.alloc_none       = main_store.alloc_none;
  assign uncross_store.alloc_entry      = main_store.alloc_entry;
  assign uncross_store.transient_count  = main_store.transient_count;
  assign uncross_store.scan_bits        = main_store.scan_bits;
  assign uncross_store.quad_records     = main_store.quad_records;

  assign own_ladder.read_entry          = main_ladder.read_entry;
  assign own_ladder.write_room          = main_ladder.write_room;
  assign own_ladder.quad_entries        = main_ladder.quad_entries;
  assign own_ladder.row_occupied        = main_ladder.row_occupied;
  assign own_ladder.row_found           = main_ladder.row_found;
  assign own_ladder.row_found_level     = main_ladder.row_found_level;
  assign own_ladder.row_bits            = main_ladder.row_bits;
  assign own_ladder.best_buy            = main_ladder.best_buy;
  assign own_ladder.best_sell           = main_ladder.best_sell;
  assign own_ladder.table_entry         = main_ladder.table_entry;
  assign sweep_ladder.read_entry        = main_ladder.read_entry;
  assign sweep_ladder.write_room        = main_ladder.write_room;
  assign sweep_ladder.quad_entries      = main_ladder.quad_entries;
  assign sweep_ladder.row_occupied      = main_ladder.row_occupied;
  assign sweep_ladder.row_found         = main_ladder.row_found;
  assign sweep_ladder.row_found_level   = main_ladder.row_found_level;
  assign sweep_ladder.row_bits          = main_ladder.row_bits;
  assign sweep_ladder.best_buy          = main_ladder.best_buy;
  assign sweep_ladder.best_sell         = main_ladder.best_sell;
  assign sweep_ladder.table_entry       = main_ladder.table_entry;
  assign cancel_ladder.read_entry       = main_ladder.read_entry;
  assign cancel_ladder.write_room       = main_ladder.write_room;
  assign cancel_ladder.quad_entries     = main_ladder.quad_entries;
  assign cancel_ladder.row_occupied     = main_ladder.row_occupied;
  assign cancel_ladder.row_found        = main_ladder.row_found;
  assign cancel_ladder.row_found_level  = main_ladder.row_found_level;
  assign cancel_ladder.row_bits         = main_ladder.row_bits;
  assign cancel_ladder.best_buy         = main_ladder.best_buy;
  assign cancel_ladder.best_sell        = main_ladder.best_sell;
  assign cancel_ladder.table_entry      = main_ladder.table_entry;
  assign uncross_ladder.read_entry      = main_ladder.read_entry;
  assign uncross_ladder.write_room      = main_ladder.write_room;
  assign uncross_ladder.quad_entries    = main_ladder.quad_entries;
  assign uncross_ladder.row_occupied    = main_ladder.row_occupied;
  assign uncross_ladder.row_found       = main_ladder.row_found;
  assign uncross_ladder.row_found_level = main_ladder.row_found_level;
  assign uncross_ladder.row_bits        = main_ladder.row_bits;
  assign uncross_ladder.best_buy        = main_ladder.best_buy;
  assign uncross_ladder.best_sell       = main_ladder.best_sell;
  assign uncross_ladder.table_entry     = main_ladder.table_entry;

  // ==========================================================================
  // Store requests
  // ==========================================================================

  // An engine that does not own the book drives no request, so each request
  // is the OR of the four. Read addresses follow the owner flags, which are
  // flops, so the late request decisions gate only enables. At most one
  // record write is requested in a cycle. Its fields default to the
  // matcher's own, whose request is the latest, and the sweep is tested
  // first, so its late record data passes only the last mux. A head read
  // right behind a level read takes its slot from the level data here,
  // after every other mux.
  always_comb begin
    main_store.read = own_store.read || sweep_store.read || cancel_store.read || uncross_store.read;
    main_store.read_slot = level_head_read ? main_ladder.read_entry.head :
        sweep_owns ? sweep_store.read_slot :
        cancel_owns ? cancel_store.read_slot :
        uncross_owns ? uncross_store.read_slot : own_store.read_slot;

    main_store.write = own_store.write || sweep_store.write || cancel_store.write ||
        uncross_store.write || (post_valid && post.rec_write);
    if (sweep_store.write) begin
      main_store.write_slot   = sweep_store.write_slot;
      main_store.write_mask   = sweep_store.write_mask;
      main_store.write_record = sweep_store.write_record;
    end else if (post_valid && post.rec_write) begin
      main_store.write_slot   = post.rec_slot;
      main_store.write_mask   = post.rec_mask;
      main_store.write_record = post.rec;
    end else if (uncross_store.write) begin
      main_store.write_slot   = uncross_store.write_slot;
      main_store.write_mask   = uncross_store.write_mask;
      main_store.write_record = uncross_store.write_record;
    end else if (cancel_store.write) begin
      main_store.write_slot   = cancel_store.write_slot;
      main_store.write_mask   = cancel_store.write_mask;
      main_store.write_record = cancel_store.write_record;
    end else begin
      main_store.write_slot   = own_store.write_slot;
      main_store.write_mask   = own_store.write_mask;
      main_store.write_record = own_store.write_record;
    end

    main_store.flag_read = cancel_store.flag_read;
    main_store.flag_slot = cancel_store.flag_slot;
    main_store.valid_set = own_store.valid_set;
    main_store.valid_set_slot = own_store.valid_set_slot;
    main_store.valid_clear = own_store.valid_clear || sweep_store.valid_clear ||
        cancel_store.valid_clear || uncross_store.valid_clear;
    main_store.valid_clear_slot = own_store.valid_clear ? own_store.valid_clear_slot :
        sweep_store.valid_clear ? sweep_store.valid_clear_slot :
        uncross_store.valid_clear ? uncross_store.valid_clear_slot : cancel_store.valid_clear_slot;

    main_store.free_push = own_store.free_push || sweep_store.free_push ||
        cancel_store.free_push || uncross_store.free_push;
    main_store.free_entry = own_store.free_push ? own_store.free_entry :
        sweep_store.free_push ? sweep_store.free_entry :
        uncross_store.free_push ? uncross_store.free_entry : cancel_store.free_entry;

    main_store.alloc_take = own_store.alloc_take;
    main_store.transient_take = own_store.transient_take;
    main_store.scan_read = cancel_store.scan_read;
    main_store.scan_row = cancel_store.scan_row;
    main_store.quad_read = cancel_store.quad_read;
    main_store.quad_base = cancel_store.quad_base;
    main_store.quad_mask = cancel_store.quad_mask;
  end

  // ==========================================================================
  // Ladder requests
  // ==========================================================================

  // Level and best-price write fields follow the owner flags, which are
  // flops, so the late write requests gate only the two enables. Only the
  // owner requests these writes, and the trailing stage writes only in a
  // cycle without an engine write, which the lane checker asserts.
  logic own_owns;

  assign own_owns = !(sweep_owns || cancel_owns || uncross_owns);

  always_comb begin
    main_ladder.read = own_ladder.read || sweep_ladder.read || cancel_ladder.read ||
        uncross_ladder.read;
    main_ladder.read_occupied = own_ladder.read_occupied;
    main_ladder.read_instr = sweep_owns ? sweep_ladder.read_instr :
        cancel_owns ? cancel_ladder.read_instr :
        uncross_owns ? uncross_ladder.read_instr : own_ladder.read_instr;
    main_ladder.read_side = sweep_owns ? sweep_ladder.read_side :
        cancel_owns ? cancel_ladder.read_side :
        uncross_owns ? uncross_ladder.read_side : own_ladder.read_side;
    main_ladder.read_level = sweep_owns ? sweep_ladder.read_level :
        cancel_owns ? cancel_ladder.read_level :
        uncross_owns ? uncross_ladder.read_level : own_ladder.read_level;

    main_ladder.write = own_ladder.write || sweep_ladder.write || cancel_ladder.write ||
        uncross_ladder.write;
    main_ladder.write_instr = sweep_owns ? sweep_ladder.write_instr :
        cancel_owns ? cancel_ladder.write_instr :
        uncross_owns ? uncross_ladder.write_instr : own_ladder.write_instr;
    main_ladder.write_side = sweep_owns ? sweep_ladder.write_side :
        cancel_owns ? cancel_ladder.write_side :
        uncross_owns ? uncross_ladder.write_side : own_ladder.write_side;
    main_ladder.write_level = sweep_owns ? sweep_ladder.write_level :
        cancel_owns ? cancel_ladder.write_level :
        uncross_owns ? uncross_ladder.write_level : own_ladder.write_level;
    main_ladder.write_entry = sweep_owns ? sweep_ladder.write_entry :
        cancel_owns ? cancel_ladder.write_entry :
        uncross_owns ? uncross_ladder.write_entry : own_ladder.write_entry;

    main_ladder.quad_read = sweep_ladder.quad_read || uncross_ladder.quad_read;
    main_ladder.quad_mask = uncross_owns ? uncross_ladder.quad_mask : sweep_ladder.quad_mask;
    main_ladder.quad_instr = uncross_owns ? uncross_ladder.quad_instr : sweep_ladder.quad_instr;
    main_ladder.quad_side = uncross_owns ? uncross_ladder.quad_side : sweep_ladder.quad_side;
    main_ladder.quad_level = uncross_owns ? uncross_ladder.quad_level : sweep_ladder.quad_level;

    main_ladder.row_read = own_ladder.row_read || sweep_ladder.row_read ||
        cancel_ladder.row_read || uncross_ladder.row_read;

    // The row address is an AND-OR of the owner flags, because it selects
    // the bitmap row in the cycle of the read
    main_ladder.row_instr = (sweep_owns ? sweep_ladder.row_instr : '0) |
        (cancel_owns ? cancel_ladder.row_instr : '0) |
        (uncross_owns ? uncross_ladder.row_instr : '0) |
        (own_owns ? own_ladder.row_instr : '0);
    main_ladder.row_side = (sweep_owns && sweep_ladder.row_side) ||
        (cancel_owns && cancel_ladder.row_side) ||
        (uncross_owns && uncross_ladder.row_side) || (own_owns && own_ladder.row_side);
    main_ladder.row_level = (sweep_owns ? sweep_ladder.row_level : '0) |
        (cancel_owns ? cancel_ladder.row_level : '0) |
        (uncross_owns ? uncross_ladder.row_level : '0) |
        (own_owns ? own_ladder.row_level : '0);

    main_ladder.bit_write = own_ladder.bit_write || sweep_ladder.bit_write ||
        cancel_ladder.bit_write || uncross_ladder.bit_write;
    // Bit write fields follow the owner flags, because the occupancy bit of a
    // row read compares them in the same cycle. Only the owner writes bits.
    main_ladder.bit_value = sweep_owns ? sweep_ladder.bit_value :
        cancel_owns ? cancel_ladder.bit_value :
        uncross_owns ? uncross_ladder.bit_value : own_ladder.bit_value;
    main_ladder.bit_instr = sweep_owns ? sweep_ladder.bit_instr :
        cancel_owns ? cancel_ladder.bit_instr :
        uncross_owns ? uncross_ladder.bit_instr : own_ladder.bit_instr;
    main_ladder.bit_side = sweep_owns ? sweep_ladder.bit_side :
        cancel_owns ? cancel_ladder.bit_side :
        uncross_owns ? uncross_ladder.bit_side : own_ladder.bit_side;
    main_ladder.bit_level = sweep_owns ? sweep_ladder.bit_level :
        cancel_owns ? cancel_ladder.bit_level :
        uncross_owns ? uncross_ladder.bit_level : own_ladder.bit_level;

    main_ladder.best_write = own_ladder.best_write || sweep_ladder.best_write ||
        cancel_ladder.best_write || uncross_ladder.best_write;
    main_ladder.best_write_instr = sweep_owns ? sweep_ladder.best_write_instr :
        cancel_owns ? cancel_ladder.best_write_instr :
        uncross_owns ? uncross_ladder.best_write_instr : own_ladder.best_write_instr;
    main_ladder.best_write_side = sweep_owns ? sweep_ladder.best_write_side :
        cancel_owns ? cancel_ladder.best_write_side :
        uncross_owns ? uncross_ladder.best_write_side : own_ladder.best_write_side;
    main_ladder.best_write_value = sweep_owns ? sweep_ladder.best_write_value :
        cancel_owns ? cancel_ladder.best_write_value :
        uncross_owns ? uncross_ladder.best_write_value : own_ladder.best_write_value;

    main_ladder.best_instr = cancel_owns ? cancel_ladder.best_instr :
        uncross_owns ? uncross_ladder.best_instr : own_ladder.best_instr;
    main_ladder.table_read = cancel_ladder.table_read;
    main_ladder.table_instr = cancel_ladder.table_instr;

    if (post_valid && post.level_write) begin
      main_ladder.write       = 1'b1;
      main_ladder.write_instr = post.level_instr;
      main_ladder.write_side  = post.level_side;
      main_ladder.write_level = post.level_index;
      main_ladder.write_entry = post.level;
    end
    if (post_valid && post.best_write) begin
      main_ladder.best_write       = 1'b1;
      main_ladder.best_write_instr = post.best_instr;
      main_ladder.best_write_side  = post.best_side;
      main_ladder.best_write_value = post.best;
    end
  end

endmodule
