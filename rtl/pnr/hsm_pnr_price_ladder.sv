// ============================================================================
// hsm_pnr_price_ladder.sv : price ladder with flat ports for layout
// ============================================================================

module hsm_pnr_price_ladder
  import hsm_pkg::*;
  import hsm_lane_pkg::*;
#(
    parameter int LANE_INSTRUMENTS = 256
) (
    input logic clk,
    input logic rst_n,

    // Level reads and writes
    input  logic                       read,
    input  logic                       read_occupied,
    input  logic   [LOCAL_INSTR_W-1:0] read_instr,
    input  logic                       read_side,
    input  logic   [      LEVEL_W-1:0] read_level,
    output level_t                     read_entry,
    input  logic                       write,
    input  logic   [LOCAL_INSTR_W-1:0] write_instr,
    input  logic                       write_side,
    input  logic   [      LEVEL_W-1:0] write_level,
    input  level_t                     write_entry,
    output logic                       write_room,

    // Quad reads
    input  logic                                    quad_read,
    input  logic   [              3:0]              quad_mask,
    input  logic   [LOCAL_INSTR_W-1:0]              quad_instr,
    input  logic                                    quad_side,
    input  logic   [              3:0][LEVEL_W-1:0] quad_level,
    output level_t [              3:0]              quad_entries,

    // Occupancy rows and bits
    input  logic                     row_read,
    input  logic [LOCAL_INSTR_W-1:0] row_instr,
    input  logic                     row_side,
    input  logic [      LEVEL_W-1:0] row_level,
    output logic                     row_occupied,
    output logic                     row_found,
    output logic [      LEVEL_W-1:0] row_found_level,
    output logic [   NUM_LEVELS-1:0] row_bits,
    input  logic                     bit_write,
    input  logic                     bit_value,
    input  logic [LOCAL_INSTR_W-1:0] bit_instr,
    input  logic                     bit_side,
    input  logic [      LEVEL_W-1:0] bit_level,

    // Best prices
    input  logic  [LOCAL_INSTR_W-1:0] best_instr,
    output best_t                     best_buy,
    output best_t                     best_sell,
    input  logic                      best_write,
    input  logic  [LOCAL_INSTR_W-1:0] best_write_instr,
    input  logic                      best_write_side,
    input  best_t                     best_write_value,

    // Instrument table copy
    input  logic                            table_read,
    input  logic        [LOCAL_INSTR_W-1:0] table_instr,
    output lane_instr_t                     table_entry,
    input  logic                            cfg_write,
    input  logic        [LOCAL_INSTR_W-1:0] cfg_local,
    input  logic        [      INSTR_W-1:0] cfg_instrument,
    input  logic        [      PRICE_W-1:0] cfg_base,

    // Best price forwarding
    input logic                      forward_best,
    input logic  [LOCAL_INSTR_W-1:0] forward_instr,
    input logic                      forward_side,
    input best_t                     forward_value
);

  hsm_ladder_if port ();

  // Level reads and writes
  assign port.read          = read;
  assign port.read_occupied = read_occupied;
  assign port.read_instr    = read_instr;
  assign port.read_side     = read_side;
  assign port.read_level    = read_level;
  assign read_entry         = port.read_entry;
  assign port.write         = write;
  assign port.write_instr   = write_instr;
  assign port.write_side    = write_side;
  assign port.write_level   = write_level;
  assign port.write_entry   = write_entry;
  assign write_room         = port.write_room;

  // Quad reads
  assign port.quad_read     = quad_read;
  assign port.quad_mask     = quad_mask;
  assign port.quad_instr    = quad_instr;
  assign port.quad_side     = quad_side;
  for (genvar q = 0; q < 4; q++) begin : g_quad
    assign port.quad_level[q] = quad_level[q];
    assign quad_entries[q]    = port.quad_entries[q];
  end

  // Occupancy rows and bits
  assign port.row_read         = row_read;
  assign port.row_instr        = row_instr;
  assign port.row_side         = row_side;
  assign port.row_level        = row_level;
  assign row_occupied          = port.row_occupied;
  assign row_found             = port.row_found;
  assign row_found_level       = port.row_found_level;
  assign row_bits              = port.row_bits;
  assign port.bit_write        = bit_write;
  assign port.bit_value        = bit_value;
  assign port.bit_instr        = bit_instr;
  assign port.bit_side         = bit_side;
  assign port.bit_level        = bit_level;

  // Best prices
  assign port.best_instr       = best_instr;
  assign best_buy              = port.best_buy;
  assign best_sell             = port.best_sell;
  assign port.best_write       = best_write;
  assign port.best_write_instr = best_write_instr;
  assign port.best_write_side  = best_write_side;
  assign port.best_write_value = best_write_value;

  // Instrument table copy
  assign port.table_read       = table_read;
  assign port.table_instr      = table_instr;
  assign table_entry           = port.table_entry;

  hsm_price_ladder #(
      .LANE_INSTRUMENTS(LANE_INSTRUMENTS)
  ) u_ladder (
      .clk           (clk),
      .rst_n         (rst_n),
      .port          (port),
      .cfg_write     (cfg_write),
      .cfg_local     (cfg_local),
      .cfg_instrument(cfg_instrument),
      .cfg_base      (cfg_base),
      .forward_best  (forward_best),
      .forward_instr (forward_instr),
      .forward_side  (forward_side),
      .forward_value (forward_value)
  );

endmodule
