// ============================================================================
// hsm_pnr_implied.sv : implied unit with flat ports for layout
// ============================================================================

module hsm_pnr_implied
  import hsm_pkg::*;
  import hsm_lane_pkg::*;
#(
    parameter int LANE_INSTRUMENTS = FULL_LANE_INSTR,
    parameter int SLOTS            = RELATION_SLOTS
) (
    input  logic          clk,
    input  logic          rst_n,
    input  logic          cfg_relation,
    input  relation_cfg_t cfg_rel,
    output logic          quiet,

    // Engine port
    output logic            [MAX_LANE_INSTR-1:0] related,
    input  logic                                 phase_write,
    input  logic            [ LOCAL_INSTR_W-1:0] phase_instr,
    input  logic                                 phase_open,
    input  logic            [ LOCAL_INSTR_W-1:0] look_instr,
    input  logic                                 look_side,
    output logic                                 look_valid,
    output logic            [       LEVEL_W-1:0] look_level,
    input  logic            [ LOCAL_INSTR_W-1:0] cand_instr,
    input  logic                                 cand_side,
    output logic                                 cand_valid,
    output logic            [       LEVEL_W-1:0] cand_level,
    output implied_source_t [               1:0] cand_source,
    output logic                                 dirty,
    output logic                                 settled,
    input  logic                                 go,
    input  logic                                 tops_start,
    input  logic                                 tops_owns,
    output logic                                 tops_done,
    output logic                                 tops_fetch,
    output logic                                 tops_hold,
    output logic                                 tops_hold_next,
    input  logic                                 tops_owed,
    input  logic                                 quick_arm,
    input  logic            [ LOCAL_INSTR_W-1:0] quick_instr,
    output logic                                 tops_emit,
    output event_t                               tops_evt,
    output logic                                 fetch_read,
    output logic            [ LOCAL_INSTR_W-1:0] fetch_instr,
    output logic                                 fetch_side,
    output logic            [       LEVEL_W-1:0] fetch_level,

    // Price ladder snoop
    input logic                       book_read,
    input logic                       book_read_occupied,
    input logic                       book_row_occupied,
    input logic   [LOCAL_INSTR_W-1:0] book_read_instr,
    input logic                       book_read_side,
    input logic   [      LEVEL_W-1:0] book_read_level,
    input level_t                     book_read_entry,
    input logic                       book_write,
    input logic   [LOCAL_INSTR_W-1:0] book_write_instr,
    input logic                       book_write_side,
    input logic   [      LEVEL_W-1:0] book_write_level,
    input level_t                     book_write_entry,
    input logic   [LOCAL_INSTR_W-1:0] book_best_instr,
    input best_t                      book_best_buy,
    input best_t                      book_best_sell,
    input logic                       book_best_write,
    input logic   [LOCAL_INSTR_W-1:0] book_best_write_instr,
    input logic                       book_best_write_side,
    input best_t                      book_best_write_value
);

  hsm_implied_if port ();
  hsm_ladder_if book ();

  // Engine port
  assign related          = port.related;
  assign port.phase_write = phase_write;
  assign port.phase_instr = phase_instr;
  assign port.phase_open  = phase_open;
  assign port.look_instr  = look_instr;
  assign port.look_side   = look_side;
  assign look_valid       = port.look_valid;
  assign look_level       = port.look_level;
  assign port.cand_instr  = cand_instr;
  assign port.cand_side   = cand_side;
  assign cand_valid       = port.cand_valid;
  assign cand_level       = port.cand_level;
  assign dirty            = port.dirty;
  assign settled          = port.settled;
  assign port.go          = go;
  assign port.tops_start  = tops_start;
  assign port.tops_owns   = tops_owns;
  assign tops_done        = port.tops_done;
  assign tops_fetch       = port.tops_fetch;
  assign tops_hold        = port.tops_hold;
  assign tops_hold_next   = port.tops_hold_next;
  assign port.tops_owed   = tops_owed;
  assign port.quick_arm   = quick_arm;
  assign port.quick_instr = quick_instr;
  assign tops_emit        = port.tops_emit;
  assign tops_evt         = port.tops_evt;
  assign fetch_read       = port.fetch_read;
  assign fetch_instr      = port.fetch_instr;
  assign fetch_side       = port.fetch_side;
  assign fetch_level      = port.fetch_level;

  for (genvar s = 0; s < 2; s++) begin : g_source
    assign cand_source[s] = port.cand_source[s];
  end

  // Price ladder snoop
  assign book.read             = book_read;
  assign book.read_occupied    = book_read_occupied;
  assign book.row_occupied     = book_row_occupied;
  assign book.read_instr       = book_read_instr;
  assign book.read_side        = book_read_side;
  assign book.read_level       = book_read_level;
  assign book.read_entry       = book_read_entry;
  assign book.write            = book_write;
  assign book.write_instr      = book_write_instr;
  assign book.write_side       = book_write_side;
  assign book.write_level      = book_write_level;
  assign book.write_entry      = book_write_entry;
  assign book.best_instr       = book_best_instr;
  assign book.best_buy         = book_best_buy;
  assign book.best_sell        = book_best_sell;
  assign book.best_write       = book_best_write;
  assign book.best_write_instr = book_best_write_instr;
  assign book.best_write_side  = book_best_write_side;
  assign book.best_write_value = book_best_write_value;

  hsm_implied #(
      .LANE_INSTRUMENTS(LANE_INSTRUMENTS),
      .SLOTS           (SLOTS)
  ) u_implied (
      .clk         (clk),
      .rst_n       (rst_n),
      .cfg_relation(cfg_relation),
      .cfg_rel     (cfg_rel),
      .port        (port),
      .book        (book),
      .quiet       (quiet)
  );

endmodule
