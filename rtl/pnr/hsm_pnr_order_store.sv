// ============================================================================
// hsm_pnr_order_store.sv : order store with flat ports for layout
// ============================================================================

module hsm_pnr_order_store
  import hsm_pkg::*;
  import hsm_lane_pkg::*;
#(
    parameter int LANE_SLOTS = 4096
) (
    input logic clk,
    input logic rst_n,

    // Record reads and writes
    input  logic                     read,
    input  logic    [    SLOT_W-1:0] read_slot,
    output record_t                  read_record,
    input  logic                     flag_read,
    input  logic    [    SLOT_W-1:0] flag_slot,
    output logic                     read_valid,
    input  logic                     write,
    input  logic    [    SLOT_W-1:0] write_slot,
    input  logic    [REC_SLICES-1:0] write_mask,
    input  record_t                  write_record,
    output logic                     write_room,
    input  logic                     valid_set,
    input  logic    [    SLOT_W-1:0] valid_set_slot,
    input  logic                     valid_clear,
    input  logic    [    SLOT_W-1:0] valid_clear_slot,

    // Free slots
    output logic        alloc_valid,
    output logic        alloc_none,
    output free_entry_t alloc_entry,
    input  logic        alloc_take,
    input  logic        free_push,
    input  free_entry_t free_entry,

    // Valid-flag scan and quad reads
    input  logic    [SLOT_W-SCAN_BITS_W-1:0] scan_row,
    input  logic                             scan_read,
    output logic    [        SCAN_ROW_W-1:0] scan_bits,
    input  logic                             quad_read,
    input  logic    [            SLOT_W-1:0] quad_base,
    input  logic    [                   3:0] quad_mask,
    output record_t [                   3:0] quad_records,

    // Transient IDs
    output logic [SLOT_W+GEN_W-1:0] transient_count,
    input  logic                    transient_take,

    output logic [$clog2(LANE_SLOTS+1)-1:0] occupancy
);

  hsm_store_if port ();

  // Record reads and writes
  assign port.read             = read;
  assign port.read_slot        = read_slot;
  assign read_record           = port.read_record;
  assign port.flag_read        = flag_read;
  assign port.flag_slot        = flag_slot;
  assign read_valid            = port.read_valid;
  assign port.write            = write;
  assign port.write_slot       = write_slot;
  assign port.write_mask       = write_mask;
  assign port.write_record     = write_record;
  assign write_room            = port.write_room;
  assign port.valid_set        = valid_set;
  assign port.valid_set_slot   = valid_set_slot;
  assign port.valid_clear      = valid_clear;
  assign port.valid_clear_slot = valid_clear_slot;

  // Free slots
  assign alloc_valid           = port.alloc_valid;
  assign alloc_none            = port.alloc_none;
  assign alloc_entry           = port.alloc_entry;
  assign port.alloc_take       = alloc_take;
  assign port.free_push        = free_push;
  assign port.free_entry       = free_entry;

  // Valid-flag scan and quad reads
  assign port.scan_read        = scan_read;
  assign port.scan_row         = scan_row;
  assign scan_bits             = port.scan_bits;
  assign port.quad_read        = quad_read;
  assign port.quad_base        = quad_base;
  assign port.quad_mask        = quad_mask;
  for (genvar q = 0; q < 4; q++) begin : g_quad
    assign quad_records[q] = port.quad_records[q];
  end

  // Transient IDs
  assign transient_count     = port.transient_count;
  assign port.transient_take = transient_take;

  hsm_order_store #(
      .LANE_SLOTS(LANE_SLOTS)
  ) u_store (
      .clk      (clk),
      .rst_n    (rst_n),
      .port     (port),
      .occupancy(occupancy)
  );

endmodule
