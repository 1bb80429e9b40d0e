// ============================================================================
// hsm_tb_types.svh : message, report and update layouts, random source
// ============================================================================

// ----------------------------------------------------------------------------
// Sizes and codes
// ----------------------------------------------------------------------------
localparam int PORTS            = 16;
localparam int MAX_LANES        = 4;
localparam int INSTRUMENTS      = 1024;
localparam int LEVELS           = 256;
localparam longint AHEAD_LIMIT  = 64'd1 << 30;

typedef enum int {
  MSG_ADD         = 1,
  MSG_CANCEL      = 2,
  MSG_REPLACE     = 3,
  MSG_MASS_CANCEL = 4,
  MSG_HEARTBEAT   = 5,
  MSG_CONTROL     = 6
} msg_kind_e;

typedef enum int {
  TIF_REST    = 0,
  TIF_IOC     = 1,
  TIF_FOK     = 2,
  TIF_INVALID = 3
} tif_e;

typedef enum int {
  STP_NONE      = 0,
  STP_AGGRESSOR = 1,
  STP_RESTING   = 2,
  STP_BOTH      = 3
} stp_e;

typedef enum int {
  ACTION_PHASE     = 0,
  ACTION_REFERENCE = 1,
  ACTION_KILL      = 2,
  ACTION_INVALID   = 3
} action_e;

typedef enum int {
  PHASE_CLOSED  = 0,
  PHASE_PREOPEN = 1,
  PHASE_OPEN    = 2,
  PHASE_HALTED  = 3
} phase_e;

typedef enum int {
  R_ACCEPTED             = 0,
  R_UNKNOWN_TYPE         = 1,
  R_WRONG_PORT           = 2,
  R_SESSION_UNCONFIGURED = 3,
  R_SESSION_DISABLED     = 4,
  R_SESSION_KILLED       = 5,
  R_NO_PRIVILEGE         = 6,
  R_BAD_FIELD            = 7,
  R_THROTTLED            = 8,
  R_TS_BEHIND            = 9,
  R_TS_AHEAD             = 10,
  R_QTY_LIMIT            = 11,
  R_UNKNOWN_INSTRUMENT   = 12,
  R_OUT_OF_BAND          = 13,
  R_PHASE                = 14,
  R_LANE_DISABLED        = 15,
  R_INSTRUMENT_MISMATCH  = 16,
  R_UNKNOWN_ORDER        = 17,
  R_NOT_OWNER            = 18,
  R_NO_FREE_SLOT         = 19,
  R_POST_ONLY            = 20
} reason_e;

typedef enum int {
  C_REQUESTED     = 1,
  C_IOC           = 2,
  C_FOK           = 3,
  C_STP_AGGRESSOR = 4,
  C_STP_RESTING   = 5,
  C_MASS          = 6,
  C_KILL          = 7
} cancel_reason_e;

typedef enum int {
  RPT_ACK         = 1,
  RPT_REJECT      = 2,
  RPT_FILL        = 3,
  RPT_CANCELLED   = 4,
  RPT_REPLACED    = 5,
  RPT_CONTROL_ACK = 6,
  RPT_MASS_ACK    = 7
} report_kind_e;

typedef enum int {
  MD_LEVEL     = 1,
  MD_TRADE     = 2,
  MD_PHASE     = 3,
  MD_AUCTION   = 4,
  MD_REFERENCE = 5,
  MD_IMPLIED   = 6
} md_kind_e;

typedef enum int {
  KIND_OUTRIGHT = 0,
  KIND_SPREAD   = 1
} instrument_kind_e;

typedef enum int {
  TBL_OK        = 0,
  TBL_RUNNING   = 1,
  TBL_LEGS      = 2,
  TBL_LEG_FULL  = 3,
  TBL_SAME_LEGS = 4,
  TBL_SLOTS     = 5,
  TBL_LOCKED    = 6,
  TBL_OPEN      = 7
} table_status_e;

// Relation slots of one lane and the width of the level constant
localparam int RELATION_SLOTS = 64;
localparam int OFFSET_MIN     = -2048;
localparam int OFFSET_MAX     = 2047;

// Corner events that the models report to coverage
typedef enum int {
  STP_FIRST_LEVEL = 0,
  STP_INNER_LEVEL = 1,
  STP_LAST_LEVEL  = 2
} stp_position_e;

typedef enum int {
  FOK_SHORT = 0,
  FOK_EXACT = 1,
  FOK_OVER  = 2
} fok_outcome_e;

typedef enum int {
  LOOKUP_FOUND     = 0,
  LOOKUP_TRANSIENT = 1,
  LOOKUP_BEYOND    = 2,
  LOOKUP_EMPTY     = 3,
  LOOKUP_STALE     = 4
} lookup_outcome_e;

typedef enum int {
  SLOT_FRESH      = 0,
  SLOT_FREE_QUEUE = 1,
  SLOT_EXHAUSTED  = 2
} slot_source_e;

typedef enum int {
  LAG_SKEW    = 1,
  LAG_STOPPED = 2
} release_lag_e;

// A throttled kill is counted apart from other control messages
localparam int THROTTLED_KILL = 8;

typedef enum int {
  RULE_NONE      = 0,
  RULE_VOLUME    = 1,
  RULE_IMBALANCE = 2,
  RULE_REFERENCE = 3,
  RULE_LOWER     = 4
} price_rule_e;

typedef enum int {
  REF_BELOW_BAND  = 0,
  REF_BELOW_RANGE = 1,
  REF_IN_RANGE    = 2,
  REF_ABOVE_RANGE = 3,
  REF_ABOVE_BAND  = 4
} reference_place_e;

// ----------------------------------------------------------------------------
// Ingress message, one beat
// ----------------------------------------------------------------------------
typedef struct packed {
  logic [47:0] client_id;
  logic [31:0] order_id;
  logic [15:0] quantity;
  logic [31:0] price;
  logic [63:0] timestamp;
  logic [15:0] display;
  logic [2:0]  reserved;
  logic        injected;
  logic [1:0]  phase;
  logic [1:0]  action;
  logic        scope;
  logic [1:0]  stp;
  logic        post_only;
  logic [1:0]  tif;
  logic        market;
  logic        side;
  logic [9:0]  instrument;
  logic        late;
  logic [4:0]  verdict;
  logic [11:0] session;
  logic [3:0]  kind;
} msg_t;

// ----------------------------------------------------------------------------
// Execution report, one beat
// ----------------------------------------------------------------------------
// Bits 251:204 carry the client ID, or the fill price and leaves in a fill.
// Bit 252 marks an implied fill.
typedef struct packed {
  logic [2:0]  reserved;
  logic        implied;
  logic [47:0] tail;
  logic [15:0] quantity;
  logic [25:0] order_id;
  logic [9:0]  instrument;
  logic [11:0] session;
  logic        aggressor;
  logic        side;
  logic        late;
  logic [4:0]  reason;
  logic [3:0]  kind;
  logic [63:0] global_seq;
  logic [63:0] channel_seq;
} report_t;

// ----------------------------------------------------------------------------
// Market-data update, one beat
// ----------------------------------------------------------------------------
typedef struct packed {
  logic [11:0] reserved;
  logic        implied;
  logic        auction;
  logic [31:0] imbalance;
  logic [1:0]  phase;
  logic [31:0] quantity;
  logic [31:0] price;
  logic [9:0]  instrument;
  logic        side;
  logic        late;
  logic [3:0]  kind;
  logic [63:0] global_seq;
  logic [63:0] channel_seq;
} md_t;

// ----------------------------------------------------------------------------
// Implied top update, one or two tops a beat
// ----------------------------------------------------------------------------
typedef struct packed {
  logic [31:0] quantity;
  logic [7:0]  level;
  logic        exists;
  logic        side;
  logic [9:0]  instrument;
} implied_top_t;

typedef struct packed {
  implied_top_t second;
  logic         two;
  implied_top_t first;
} implied_pair_t;

typedef struct packed {
  logic [17:0]   reserved;
  implied_pair_t pair;
  logic          late;
  logic [3:0]    kind;
  logic [63:0]   global_seq;
  logic [63:0]   channel_seq;
} md_implied_t;

// ----------------------------------------------------------------------------
// Order ID fields
// ----------------------------------------------------------------------------
function automatic logic [25:0] make_order_id(bit transient, int lane, int slot, int gen);
  return {transient, 2'(lane), 15'(slot), 8'(gen)};
endfunction

function automatic logic [25:0] make_transient_id(int lane, int count);
  return {1'b1, 2'(lane), 23'(count)};
endfunction

function automatic int id_lane(logic [31:0] id);
  return int'(id[24:23]);
endfunction

function automatic int id_slot(logic [31:0] id);
  return int'(id[22:8]);
endfunction

function automatic int id_gen(logic [31:0] id);
  return int'(id[7:0]);
endfunction

// ----------------------------------------------------------------------------
// Ordering key
// ----------------------------------------------------------------------------
typedef logic [67:0] key_t;

function automatic key_t make_key(logic [63:0] ts, int port);
  logic [3:0] rank;
  rank = 4'(port) - ts[3:0];
  return {ts, rank};
endfunction

// ----------------------------------------------------------------------------
// Sequence order
// ----------------------------------------------------------------------------
// Sequence numbers wrap from 2^64 - 1 to 0, so their order is the sign of
// the difference
function automatic bit seq_earlier(logic [63:0] first, logic [63:0] second);
  return $signed(first - second) < 0;
endfunction

function automatic bit seq_within(logic [63:0] seq, logic [63:0] first, logic [63:0] last);
  return !seq_earlier(seq, first) && !seq_earlier(last, seq);
endfunction

// ----------------------------------------------------------------------------
// Random source
// ----------------------------------------------------------------------------
// A private xorshift generator per stimulus stream, so one stream can be
// replayed while delays and backpressure draw from another.
class hsm_tb_random;
  bit [63:0] state;

  function new(bit [63:0] seed);
    state = seed ^ 64'h9E37_79B9_7F4A_7C15;
    if (state == 0) state = 1;
    repeat (4) void'(next());
  endfunction

  function bit [63:0] next();
    state ^= state << 13;
    state ^= state >> 7;
    state ^= state << 17;
    return state;
  endfunction

  function int below(int limit);
    if (limit <= 0) return 0;
    return int'(next() % 64'(limit));
  endfunction

  function int range(int low, int high);
    return low + below(high - low + 1);
  endfunction

  function bit chance(int percent);
    return below(100) < percent;
  endfunction
endclass
