// ============================================================================
// hsm_ladder_if.sv : matcher access to the price ladder
// ============================================================================

interface hsm_ladder_if;

  import hsm_pkg::*;
  import hsm_lane_pkg::*;

  // Level read, data in the next cycle. A read under read_occupied is made
  // only when the row read of the last cycle found its level occupied.
  logic                            read;
  logic                            read_occupied;
  logic        [LOCAL_INSTR_W-1:0] read_instr;
  logic                            read_side;
  logic        [      LEVEL_W-1:0] read_level;
  level_t                          read_entry;

  // Posted level write
  logic                            write;
  logic        [LOCAL_INSTR_W-1:0] write_instr;
  logic                            write_side;
  logic        [      LEVEL_W-1:0] write_level;
  level_t                          write_entry;
  logic                            write_room;

  // One level from each bank, data in the next cycle
  logic                            quad_read;
  logic        [              3:0] quad_mask;
  logic        [LOCAL_INSTR_W-1:0] quad_instr;
  logic                            quad_side;
  logic        [      LEVEL_W-1:0] quad_level       [4];
  level_t                          quad_entries     [4];

  // Occupancy row read, results in the next cycle
  logic                            row_read;
  logic        [LOCAL_INSTR_W-1:0] row_instr;
  logic                            row_side;
  logic        [      LEVEL_W-1:0] row_level;
  logic                            row_occupied;
  logic                            row_found;
  logic        [      LEVEL_W-1:0] row_found_level;
  logic        [   NUM_LEVELS-1:0] row_bits;

  // Occupancy bit update
  logic                            bit_write;
  logic                            bit_value;
  logic        [LOCAL_INSTR_W-1:0] bit_instr;
  logic                            bit_side;
  logic        [      LEVEL_W-1:0] bit_level;

  // Best price lookup and update
  logic        [LOCAL_INSTR_W-1:0] best_instr;
  best_t                           best_buy;
  best_t                           best_sell;
  logic                            best_write;
  logic        [LOCAL_INSTR_W-1:0] best_write_instr;
  logic                            best_write_side;
  best_t                           best_write_value;

  // Instrument table copy, data in the next cycle
  logic                            table_read;
  logic        [LOCAL_INSTR_W-1:0] table_instr;
  lane_instr_t                     table_entry;

  modport ladder(
      input read,
      input read_occupied,
      input read_instr,
      input read_side,
      input read_level,
      output read_entry,
      input write,
      input write_instr,
      input write_side,
      input write_level,
      input write_entry,
      output write_room,
      input quad_read,
      input quad_mask,
      input quad_instr,
      input quad_side,
      input quad_level,
      output quad_entries,
      input row_read,
      input row_instr,
      input row_side,
      input row_level,
      output row_occupied,
      output row_found,
      output row_found_level,
      output row_bits,
      input bit_write,
      input bit_value,
      input bit_instr,
      input bit_side,
      input bit_level,
      input best_instr,
      output best_buy,
      output best_sell,
      input best_write,
      input best_write_instr,
      input best_write_side,
      input best_write_value,
      input table_read,
      input table_instr,
      output table_entry
  );

  modport matcher(
      output read,
      output read_occupied,
      output read_instr,
      output read_side,
      output read_level,
      input read_entry,
      output write,
      output write_instr,
      output write_side,
      output write_level,
      output write_entry,
      input write_room,
      output quad_read,
      output quad_mask,
      output quad_instr,
      output quad_side,
      output quad_level,
      input quad_entries,
      output row_read,
      output row_instr,
      output row_side,
      output row_level,
      input row_occupied,
      input row_found,
      input row_found_level,
      input row_bits,
      output bit_write,
      output bit_value,
      output bit_instr,
      output bit_side,
      output bit_level,
      output best_instr,
      input best_buy,
      input best_sell,
      output best_write,
      output best_write_instr,
      output best_write_side,
      output best_write_value,
      output table_read,
      output table_instr,
      input table_entry
  );

  // Book changes as the ladder sees them, for the implied unit
  modport monitor(
      input read,
      input read_occupied,
      input row_occupied,
      input read_instr,
      input read_side,
      input read_level,
      input read_entry,
      input write,
      input write_instr,
      input write_side,
      input write_level,
      input write_entry,
      input best_instr,
      input best_buy,
      input best_sell,
      input best_write,
      input best_write_instr,
      input best_write_side,
      input best_write_value
  );

endinterface
