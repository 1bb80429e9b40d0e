// ============================================================================
// hsm_store_if.sv : matcher access to the order store
// ============================================================================

interface hsm_store_if;

  import hsm_pkg::*;
  import hsm_lane_pkg::*;

  // Record read, data in the next cycle
  logic                                 read;
  logic        [            SLOT_W-1:0] read_slot;
  record_t                              read_record;

  // Valid flag read, flag in the next cycle
  logic                                 flag_read;
  logic        [            SLOT_W-1:0] flag_slot;
  logic                                 read_valid;

  // Posted record write
  logic                                 write;
  logic        [            SLOT_W-1:0] write_slot;
  logic        [        REC_SLICES-1:0] write_mask;
  record_t                              write_record;
  logic                                 write_room;

  // Slot valid flags
  logic                                 valid_set;
  logic        [            SLOT_W-1:0] valid_set_slot;
  logic                                 valid_clear;
  logic        [            SLOT_W-1:0] valid_clear_slot;

  // Slot allocation and release
  logic                                 alloc_valid;
  logic                                 alloc_none;
  free_entry_t                          alloc_entry;
  logic                                 alloc_take;
  logic                                 free_push;
  free_entry_t                          free_entry;

  // Valid flag row for the mass-cancel scan, data in the next cycle
  logic                                 scan_read;
  logic        [SLOT_W-SCAN_BITS_W-1:0] scan_row;
  logic        [        SCAN_ROW_W-1:0] scan_bits;

  // Aligned quad of records, one a bank, data in the next cycle
  logic                                 quad_read;
  logic        [            SLOT_W-1:0] quad_base;
  logic        [                   3:0] quad_mask;
  record_t                              quad_records     [4];

  // Transient order IDs
  logic        [      SLOT_W+GEN_W-1:0] transient_count;
  logic                                 transient_take;

  modport store(
      input read,
      input read_slot,
      output read_record,
      input flag_read,
      input flag_slot,
      output read_valid,
      input write,
      input write_slot,
      input write_mask,
      input write_record,
      output write_room,
      input valid_set,
      input valid_set_slot,
      input valid_clear,
      input valid_clear_slot,
      output alloc_valid,
      output alloc_none,
      output alloc_entry,
      input alloc_take,
      input free_push,
      input free_entry,
      input scan_read,
      input scan_row,
      output scan_bits,
      input quad_read,
      input quad_base,
      input quad_mask,
      output quad_records,
      output transient_count,
      input transient_take
  );

  modport matcher(
      output read,
      output read_slot,
      input read_record,
      output flag_read,
      output flag_slot,
      input read_valid,
      output write,
      output write_slot,
      output write_mask,
      output write_record,
      input write_room,
      output valid_set,
      output valid_set_slot,
      output valid_clear,
      output valid_clear_slot,
      input alloc_valid,
      input alloc_none,
      input alloc_entry,
      output alloc_take,
      output free_push,
      output free_entry,
      output scan_read,
      output scan_row,
      input scan_bits,
      output quad_read,
      output quad_base,
      output quad_mask,
      input quad_records,
      input transient_count,
      output transient_take
  );

endinterface
