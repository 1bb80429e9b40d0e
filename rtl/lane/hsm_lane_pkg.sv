// ============================================================================
// hsm_lane_pkg.sv : order record and level layouts of a lane
// ============================================================================

package hsm_lane_pkg;

  import hsm_pkg::*;

  // ==========================================================================
  // Order record
  // ==========================================================================

  // A record is five 32-bit slices, each with its own write enable. The
  // neighbour link writes of an unlink touch one slice only, so a slice holds
  // either a link and fields every order of the level shares, or fields that
  // are always written together.
  localparam int REC_SLICE_W = 32;
  localparam int REC_SLICES = 5;
  localparam int REC_W = REC_SLICE_W * REC_SLICES;

  localparam logic [REC_SLICES-1:0] SLICE_NEXT = 5'b00001;
  localparam logic [REC_SLICES-1:0] SLICE_PREV = 5'b00010;
  localparam logic [REC_SLICES-1:0] SLICE_QTY = 5'b00100;
  localparam logic [REC_SLICES-1:0] SLICE_ID = 5'b01000;
  localparam logic [REC_SLICES-1:0] SLICE_OWNER = 5'b10000;
  localparam logic [REC_SLICES-1:0] SLICE_ALL =
      SLICE_NEXT | SLICE_PREV | SLICE_QTY | SLICE_ID | SLICE_OWNER;

  typedef struct packed {
    logic [GEN_W-1:0]         gen;
    logic [SLOT_W-1:0]        prev;
    logic [SLOT_W-1:0]        next;
    logic [LOCAL_INSTR_W-1:0] instr;
    logic                     side;
    logic [LEVEL_W-1:0]       level;
    logic [SESSION_W-1:0]     session;
    logic [FIRM_W-1:0]        firm;
    logic [QTY_W-1:0]         open;
    logic [QTY_W-1:0]         visible;
    logic [QTY_W-1:0]         display;
  } record_t;

  // The head of a level has prev pointing to itself and the tail has next
  // pointing to itself.
  function automatic logic [REC_W-1:0] pack_record(record_t rec);
    return {
      8'd0,
      rec.session,
      rec.firm,
      8'd0,
      rec.gen,
      rec.display,
      rec.open,
      rec.visible,
      17'd0,
      rec.prev,
      rec.next,
      rec.side,
      rec.level,
      rec.instr
    };
  endfunction

  // The pad bits of the word are never read
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic record_t unpack_record(logic [REC_W-1:0] word);
    record_t rec;
    rec.instr   = word[7:0];
    rec.level   = word[15:8];
    rec.side    = word[16];
    rec.next    = word[31:17];
    rec.prev    = word[46:32];
    rec.visible = word[79:64];
    rec.open    = word[95:80];
    rec.display = word[111:96];
    rec.gen     = word[119:112];
    rec.firm    = word[139:128];
    rec.session = word[151:140];
    return rec;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // ==========================================================================
  // Price level
  // ==========================================================================

  typedef struct packed {
    logic [SLOT_W-1:0]  head;
    logic [SLOT_W-1:0]  tail;
    logic [TOTAL_W-1:0] visible;
    logic [TOTAL_W-1:0] hidden;
  } level_t;

  localparam int LEVEL_ENTRY_W = $bits(level_t);

  // ==========================================================================
  // Free-slot queue
  // ==========================================================================

  typedef struct packed {
    logic [SLOT_W-1:0] slot;
    logic [GEN_W-1:0]  gen;
  } free_entry_t;

  localparam int FREE_ENTRY_W = $bits(free_entry_t);
  localparam int FREE_GROUP = 5;

  // ==========================================================================
  // Best price of one book side
  // ==========================================================================

  typedef struct packed {
    logic               valid;
    logic [LEVEL_W-1:0] level;
  } best_t;

  // Level quads of the uncross, one level of each bank
  localparam int QUAD_INDEX_W = LEVEL_W - 2;

  // Valid flags are read 128 to a row
  localparam int SCAN_ROW_W = 128;
  localparam int SCAN_BITS_W = 7;

  // Instrument table copy entry
  typedef struct packed {
    logic [INSTR_W-1:0] instrument;
    logic [PRICE_W-1:0] base;
  } lane_instr_t;

  localparam int LANE_INSTR_W = $bits(lane_instr_t);

  // ==========================================================================
  // Implied liquidity
  // ==========================================================================

  // One source book of an implied price: lane-local and global instrument,
  // side, best level and band base
  typedef struct packed {
    logic [LOCAL_INSTR_W-1:0] instr;
    logic                     side;
    logic [LEVEL_W-1:0]       level;
    logic [INSTR_W-1:0]       instrument;
    logic [PRICE_W-1:0]       base;
  } implied_source_t;

  // The candidates of the implied unit reflect every book change seen on
  // the ladder port this many cycles earlier or more
  localparam int CAND_LATENCY = 2;

  // ==========================================================================
  // Trailing stage request
  // ==========================================================================

  // The last writes and the level event of a command, run in the first
  // cycle of the next command. The level totals take their deltas there, so
  // the adder sits behind a flop and not behind a RAM read. sum_event puts
  // the new visible total into the event, and the event price is the base in
  // evt.price plus level_index.
  typedef struct packed {
    logic                     rec_write;
    logic [SLOT_W-1:0]        rec_slot;
    logic [REC_SLICES-1:0]    rec_mask;
    record_t                  rec;
    logic                     level_write;
    logic [LOCAL_INSTR_W-1:0] level_instr;
    logic                     level_side;
    logic [LEVEL_W-1:0]       level_index;
    level_t                   level;
    logic [TOTAL_W-1:0]       visible_delta;
    logic [TOTAL_W-1:0]       hidden_delta;
    logic                     sum_event;
    logic                     best_write;
    logic [LOCAL_INSTR_W-1:0] best_instr;
    logic                     best_side;
    best_t                    best;
    logic                     emit;
    event_t                   evt;
    logic                     end_cmd;
    logic                     last;
  } trail_t;

  // ==========================================================================
  // Helpers
  // ==========================================================================

  // An opposite level is reached when the aggressor limit reaches it
  function automatic logic reaches(logic side, logic [LEVEL_W-1:0] limit,
                                   logic [LEVEL_W-1:0] opposite);
    return (side == SIDE_BUY) ? (opposite <= limit) : (opposite >= limit);
  endfunction

  function automatic logic [QTY_W-1:0] min_qty(logic [QTY_W-1:0] a, logic [QTY_W-1:0] b);
    return (a < b) ? a : b;
  endfunction

  // A level total plus or minus a quantity. The upper half is picked by
  // the carry of the lower one, so the add is no longer than 17 bits.
  function automatic logic [TOTAL_W-1:0] total_plus(logic [TOTAL_W-1:0] total,
                                                    logic [QTY_W-1:0] qty);
    logic [QTY_W:0] low;
    low = {1'b0, total[QTY_W-1:0]} + {1'b0, qty};
    return {low[QTY_W] ? total[TOTAL_W-1:QTY_W] + 1'b1 : total[TOTAL_W-1:QTY_W], low[QTY_W-1:0]};
  endfunction

  function automatic logic [TOTAL_W-1:0] total_minus(logic [TOTAL_W-1:0] total,
                                                     logic [QTY_W-1:0] qty);
    logic [QTY_W:0] low;
    low = {1'b0, total[QTY_W-1:0]} - {1'b0, qty};
    return {low[QTY_W] ? total[TOTAL_W-1:QTY_W] - 1'b1 : total[TOTAL_W-1:QTY_W], low[QTY_W-1:0]};
  endfunction

  function automatic event_t level_event(logic side, logic [INSTR_W-1:0] instr,
                                         logic [PRICE_W-1:0] price, logic [TOTAL_W-1:0] visible);
    event_t e;
    e            = '0;
    e.kind       = EVT_LEVEL;
    e.side       = side;
    e.instrument = instr;
    e.price      = price;
    e.quantity   = visible;
    return e;
  endfunction

  function automatic event_t order_event(evt_kind_e kind, logic [REASON_W-1:0] reason, logic side,
                                         logic [INSTR_W-1:0] instr, logic [SESSION_W-1:0] session,
                                         order_id_t id, logic [QTY_W-1:0] qty,
                                         logic [CLIENT_ID_W-1:0] client);
    event_t e;
    e            = '0;
    e.kind       = kind;
    e.reason     = reason;
    e.side       = side;
    e.instrument = instr;
    e.session    = session;
    e.order_id   = id;
    e.quantity   = TOTAL_W'(qty);
    e.client_id  = client;
    return e;
  endfunction

  // A reject copies the fields of the command, and takes the command whole
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic event_t reject_event(lane_cmd_t cmd, reason_e reason);
    event_t e;
    e            = '0;
    e.kind       = EVT_REJECT;
    e.reason     = reason;
    e.side       = cmd.side;
    e.instrument = cmd.instrument;
    e.session    = cmd.session;
    e.order_id   = cmd.order_id;
    e.quantity   = TOTAL_W'(cmd.quantity);
    e.client_id  = cmd.client_id;
    return e;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

endpackage
