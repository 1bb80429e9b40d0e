// ============================================================================
// hsm_pkg.sv : message layouts, codes and sizes
// ============================================================================

package hsm_pkg;

  // ==========================================================================
  // Sizes
  // ==========================================================================

  localparam int NUM_PORTS = 16;
  localparam int PORT_W = 4;
  localparam int SESSIONS_PER_PORT = 256;
  localparam int LOCAL_SESSION_W = 8;
  localparam int NUM_SESSIONS = 4096;
  localparam int SESSION_W = 12;
  localparam int FIRM_W = 12;
  localparam int MAX_LANES = 4;
  localparam int LANE_W = 2;
  localparam int NUM_INSTRUMENTS = 1024;
  localparam int INSTR_W = 10;
  localparam int MAX_LANE_INSTR = 256;
  localparam int LOCAL_INSTR_W = 8;
  localparam int MAX_LANE_SLOTS = 32768;
  localparam int SLOT_W = 15;
  localparam int GEN_W = 8;
  localparam int NUM_LEVELS = 256;
  localparam int LEVEL_W = 8;
  localparam int QTY_W = 16;
  localparam int TOTAL_W = 32;
  localparam int PRICE_W = 32;
  localparam int TS_W = 64;
  localparam int SEQ_W = 64;
  localparam int HOLD_W = 13;
  localparam int CLIENT_ID_W = 48;
  localparam int MSG_W = 256;
  localparam int BEAT_W = 256;
  localparam int REASON_W = 5;
  localparam int ORDER_ID_FIELD_W = 32;
  localparam int PORT_FIFO_DEPTH = 256;
  localparam int ORDER_FIFO_DEPTH = 256;
  localparam int AXI_ADDR_W = 48;
  localparam int AXI_ID_W = 4;
  localparam int AXI_DATA_W = 256;
  localparam int AXI_STRB_W = AXI_DATA_W / 8;
  localparam int APB_ADDR_W = 12;
  localparam int APB_DATA_W = 32;

  // Full size and the reduced layout build
  localparam int FULL_LANES = 4;
  localparam int FULL_LANE_INSTR = 256;
  localparam int FULL_LANE_SLOTS = 32768;
  localparam int PNR_LANES = 1;
  localparam int PNR_LANE_INSTR = 64;
  localparam int PNR_LANE_SLOTS = 4096;

  // Timestamps more than this far ahead of the time of day are refused
  localparam int FUTURE_LIMIT_LOG2 = 30;

  // Spread relations of one lane
  localparam int RELATION_SLOTS = 64;
  localparam int RELATION_SLOT_W = 6;
  localparam int REL_OFFSET_W = 12;

  // ==========================================================================
  // Message types
  // ==========================================================================

  typedef enum logic [3:0] {
    MSG_ADD         = 4'd1,
    MSG_CANCEL      = 4'd2,
    MSG_REPLACE     = 4'd3,
    MSG_MASS_CANCEL = 4'd4,
    MSG_HEARTBEAT   = 4'd5,
    MSG_CONTROL     = 4'd6
  } msg_type_e;

  typedef enum logic [1:0] {
    TIF_REST = 2'd0,
    TIF_IOC  = 2'd1,
    TIF_FOK  = 2'd2
  } tif_e;

  typedef enum logic [1:0] {
    STP_NONE      = 2'd0,
    STP_AGGRESSOR = 2'd1,
    STP_RESTING   = 2'd2,
    STP_BOTH      = 2'd3
  } stp_e;

  typedef enum logic [1:0] {
    CTL_SET_PHASE     = 2'd0,
    CTL_SET_REFERENCE = 2'd1,
    CTL_KILL_SESSION  = 2'd2
  } ctl_action_e;

  typedef enum logic [1:0] {
    PHASE_CLOSED  = 2'd0,
    PHASE_PREOPEN = 2'd1,
    PHASE_OPEN    = 2'd2,
    PHASE_HALTED  = 2'd3
  } phase_e;

  localparam logic SIDE_BUY = 1'b0;
  localparam logic SIDE_SELL = 1'b1;

  localparam logic SCOPE_SESSION = 1'b0;
  localparam logic SCOPE_FIRM = 1'b1;

  // ==========================================================================
  // Ingress message, one 256-bit beat
  // ==========================================================================

  // The layout is the same for every type; a field a type does not use is
  // ignored. verdict, late and injected are written by the engine for the
  // journal.
  // The mass-cancel and kill target sits in order_id[11:0].
  typedef struct packed {
    logic [CLIENT_ID_W-1:0]      client_id;   // [255:208]
    logic [ORDER_ID_FIELD_W-1:0] order_id;    // [207:176]
    logic [QTY_W-1:0]            quantity;    // [175:160]
    logic [PRICE_W-1:0]          price;       // [159:128]
    logic [TS_W-1:0]             timestamp;   // [127:64]
    logic [QTY_W-1:0]            display;     // [63:48]
    logic [2:0]                  reserved;    // [47:45]
    logic                        injected;    // [44]
    logic [1:0]                  phase;       // [43:42]
    logic [1:0]                  action;      // [41:40]
    logic                        scope;       // [39]
    logic [1:0]                  stp;         // [38:37]
    logic                        post_only;   // [36]
    logic [1:0]                  tif;         // [35:34]
    logic                        market;      // [33]
    logic                        side;        // [32]
    logic [INSTR_W-1:0]          instrument;  // [31:22]
    logic                        late;        // [21]
    logic [REASON_W-1:0]         verdict;     // [20:16]
    logic [SESSION_W-1:0]        session;     // [15:4]
    logic [3:0]                  msg_type;    // [3:0]
  } msg_t;

  localparam int TARGET_LSB = 176;

  function automatic logic [SESSION_W-1:0] msg_target(msg_t msg);
    return msg.order_id[SESSION_W-1:0];
  endfunction

  // Sequence order
  // Sequence numbers wrap from 2^64 - 1 to 0, and the numbers in flight
  // span far less than 2^63, so the sign of the difference orders them.
  // The sign is the top bits with the borrow out of the low bits, and the
  // borrow is reduced as a tree, because synthesis built a plain compare
  // as a ripple chain.
  function automatic logic seq_before(logic [SEQ_W-1:0] first, logic [SEQ_W-1:0] second);
    logic [SEQ_W-1:0] less;
    logic [SEQ_W-1:0] equal;
    for (int bit_index = 0; bit_index < SEQ_W; bit_index++) begin
      less[bit_index]  = (bit_index < SEQ_W - 1) && !first[bit_index] && second[bit_index];
      equal[bit_index] = (bit_index == SEQ_W - 1) || (first[bit_index] == second[bit_index]);
    end
    for (int span = 1; span < SEQ_W; span = span * 2) begin
      for (int node = 0; node < SEQ_W; node += 2 * span) begin
        less[node]  = less[node+span] || (equal[node+span] && less[node]);
        equal[node] = equal[node+span] && equal[node];
      end
    end
    return first[SEQ_W-1] ^ second[SEQ_W-1] ^ less[0];
  endfunction

  // ==========================================================================
  // Order ID
  // ==========================================================================

  // IOC and FOK orders get a transient ID, which names no slot and never
  // matches a cancel or replace.
  typedef struct packed {
    logic              transient;
    logic [LANE_W-1:0] lane;
    logic [SLOT_W-1:0] slot;
    logic [GEN_W-1:0]  gen;
  } order_id_t;

  localparam int ORDER_ID_W = $bits(order_id_t);

  // ==========================================================================
  // Reject and cancel reasons
  // ==========================================================================

  typedef enum logic [REASON_W-1:0] {
    RSN_NONE                 = 5'd0,
    RSN_UNKNOWN_TYPE         = 5'd1,
    RSN_WRONG_PORT           = 5'd2,
    RSN_SESSION_UNCONFIGURED = 5'd3,
    RSN_SESSION_DISABLED     = 5'd4,
    RSN_SESSION_KILLED       = 5'd5,
    RSN_NO_PRIVILEGE         = 5'd6,
    RSN_BAD_FIELD            = 5'd7,
    RSN_THROTTLED            = 5'd8,
    RSN_TS_BEHIND            = 5'd9,
    RSN_TS_AHEAD             = 5'd10,
    RSN_QTY_LIMIT            = 5'd11,
    RSN_UNKNOWN_INSTRUMENT   = 5'd12,
    RSN_OUT_OF_BAND          = 5'd13,
    RSN_PHASE                = 5'd14,
    RSN_LANE_DISABLED        = 5'd15,
    RSN_INSTRUMENT_MISMATCH  = 5'd16,
    RSN_UNKNOWN_ORDER        = 5'd17,
    RSN_NOT_OWNER            = 5'd18,
    RSN_NO_FREE_SLOT         = 5'd19,
    RSN_POST_ONLY            = 5'd20
  } reason_e;

  typedef enum logic [REASON_W-1:0] {
    CXL_REQUESTED     = 5'd1,
    CXL_IOC           = 5'd2,
    CXL_FOK           = 5'd3,
    CXL_STP_AGGRESSOR = 5'd4,
    CXL_STP_RESTING   = 5'd5,
    CXL_MASS          = 5'd6,
    CXL_KILL          = 5'd7
  } cancel_reason_e;

  // ==========================================================================
  // Session and instrument tables
  // ==========================================================================

  // Throttle interval and depth count units of 2^THROTTLE_UNIT_LOG2 ns
  localparam int INTERVAL_W = 20;
  localparam int DEPTH_W = 28;
  localparam int THROTTLE_UNIT_LOG2 = 4;

  // Enable, killed and configured bits of every session are flops in the
  // ingress unit; the rest of the entry is RAM.
  typedef struct packed {
    logic [TS_W-1:0]       tat;           // [127:64] token state
    logic [DEPTH_W-1:0]    depth;         // [63:36]
    logic [INTERVAL_W-1:0] interval;      // [35:16]  0 = no throttle
    logic [1:0]            reserved;      // [15:14]
    logic                  priv_firm;     // [13]
    logic                  priv_control;  // [12]
    logic [FIRM_W-1:0]     firm;          // [11:0]
  } session_entry_t;

  localparam int SESSION_ENTRY_W = $bits(session_entry_t);

  typedef struct packed {
    logic configured;
    logic enabled;
    logic killed;
  } session_flags_t;

  localparam logic KIND_OUTRIGHT = 1'b0;
  localparam logic KIND_SPREAD = 1'b1;

  // A spread names its front and back legs in links 0 and 1. An outright
  // names in its links the spreads of which it is a leg, which software
  // cannot write. link_valid is zero for an entry in no relation.
  typedef struct packed {
    logic [1:0]               link_valid;
    logic [INSTR_W-1:0]       link1;
    logic [INSTR_W-1:0]       link0;
    logic                     kind;
    logic [1:0]               phase;
    logic [PRICE_W-1:0]       ref_price;
    logic [PRICE_W-1:0]       base;
    logic [LOCAL_INSTR_W-1:0] local_index;
    logic [LANE_W-1:0]        lane;
  } instr_entry_t;

  localparam int INSTR_ENTRY_W = $bits(instr_entry_t);

  // Outcome of an instrument table write, in INSTR_STATUS
  typedef enum logic [3:0] {
    TBL_OK        = 4'd0,
    TBL_RUNNING   = 4'd1,
    TBL_LEGS      = 4'd2,
    TBL_LEG_FULL  = 4'd3,
    TBL_SAME_LEGS = 4'd4,
    TBL_SLOTS     = 4'd5,
    TBL_LOCKED    = 4'd6,
    TBL_OPEN      = 4'd7
  } table_status_e;

  // One relation added to or removed from a lane's copy. offset is
  // base(front) - base(back) - base(spread), saturated to its width; an
  // offset at either end of the range never gives a price in any band.
  typedef struct packed {
    logic                            add;
    logic [LOCAL_INSTR_W-1:0]        spread_local;
    logic [LOCAL_INSTR_W-1:0]        front_local;
    logic [LOCAL_INSTR_W-1:0]        back_local;
    logic [INSTR_W-1:0]              spread;
    logic [INSTR_W-1:0]              front;
    logic [INSTR_W-1:0]              back;
    logic [PRICE_W-1:0]              spread_base;
    logic [PRICE_W-1:0]              front_base;
    logic [PRICE_W-1:0]              back_base;
    logic signed [REL_OFFSET_W-1:0]  offset;
  } relation_cfg_t;

  localparam int RELATION_CFG_W = $bits(relation_cfg_t);

  // ==========================================================================
  // Port FIFO entry and sequenced message
  // ==========================================================================

  // key_ts is the ordering timestamp: the message's own timestamp, or the
  // port watermark where that timestamp is invalid or for an injected kill.
  typedef struct packed {
    logic [TS_W-1:0]   key_ts;
    logic              injected;
    logic              priv_firm;
    logic [FIRM_W-1:0] firm;
    msg_t              msg;
  } port_entry_t;

  localparam int PORT_ENTRY_W = $bits(port_entry_t);

  typedef struct packed {
    logic [SEQ_W-1:0]  seq;
    logic [PORT_W-1:0] port;
    logic              injected;
    logic              priv_firm;
    logic [FIRM_W-1:0] firm;
    msg_t              msg;
  } seq_msg_t;

  localparam int SEQ_MSG_W = $bits(seq_msg_t);

  // ==========================================================================
  // Lane command
  // ==========================================================================

  typedef enum logic [2:0] {
    CMD_ADD         = 3'd0,
    CMD_CANCEL      = 3'd1,
    CMD_REPLACE     = 3'd2,
    CMD_MASS_CANCEL = 3'd3,
    CMD_UNCROSS     = 3'd4,
    CMD_END         = 3'd5,
    CMD_PHASE       = 3'd6
  } cmd_op_e;

  // last closes the message on this lane (its end mark). match is set when
  // the instrument trades continuously (OPEN). CMD_PHASE tells the lane the
  // new phase of an instrument in a relation, OPEN when match is set; an
  // uncross leaves its instrument OPEN.
  typedef struct packed {
    logic [2:0]               op;
    logic                     last;
    logic                     match;
    logic [LOCAL_INSTR_W-1:0] local_instr;
    logic [INSTR_W-1:0]       instrument;
    logic [PRICE_W-1:0]       base;
    logic [PRICE_W-1:0]       ref_price;
    logic                     side;
    logic                     market;
    logic [1:0]               tif;
    logic                     post_only;
    logic [1:0]               stp;
    logic [LEVEL_W-1:0]       level;
    logic [QTY_W-1:0]         quantity;
    logic [QTY_W-1:0]         display;
    logic [SESSION_W-1:0]     session;
    logic [FIRM_W-1:0]        firm;
    logic                     priv_firm;
    order_id_t                order_id;
    logic [CLIENT_ID_W-1:0]   client_id;
    logic                     mass_scope;
    logic [SESSION_W-1:0]     mass_target;
    logic                     kill;
  } lane_cmd_t;

  localparam int LANE_CMD_W = $bits(lane_cmd_t);

  // ==========================================================================
  // Lane and direct-path event
  // ==========================================================================

  typedef enum logic [3:0] {
    EVT_NONE        = 4'd0,
    EVT_ACK         = 4'd1,
    EVT_REJECT      = 4'd2,
    EVT_FILL        = 4'd3,
    EVT_CANCELLED   = 4'd4,
    EVT_REPLACED    = 4'd5,
    EVT_LEVEL       = 4'd6,
    EVT_AUCTION     = 4'd7,
    EVT_CONTROL_ACK = 4'd8,
    EVT_MASS_ACK    = 4'd9,
    EVT_PHASE       = 4'd10,
    EVT_REFERENCE   = 4'd11,
    EVT_IMPLIED     = 4'd12,
    EVT_IMPLIED_TOP = 4'd13
  } evt_kind_e;

  // One event per output unit of work; last closes the message on its
  // source. A fill carries the aggressor in the main fields and the resting
  // order in the contra fields. An uncross fill sets auction and carries the
  // bid in the main fields and the offer in the contra fields. An auction
  // event carries the imbalance quantity in client_id[31:0] and the surplus
  // side in side. An implied fill gives one EVT_IMPLIED per order, the
  // aggressor first, each with its own side, instrument, session, order ID,
  // leaves and price. EVT_IMPLIED_TOP carries one or two implied tops in its
  // low bits (implied_top_event).
  typedef struct packed {
    logic [3:0]             kind;
    logic                   last;
    logic                   auction;
    logic                   aggressor;
    logic [REASON_W-1:0]    reason;
    logic                   side;
    logic [1:0]             phase;
    logic [INSTR_W-1:0]     instrument;
    logic [SESSION_W-1:0]   session;
    order_id_t              order_id;
    logic [TOTAL_W-1:0]     quantity;
    logic [QTY_W-1:0]       leaves;
    logic [PRICE_W-1:0]     price;
    logic [CLIENT_ID_W-1:0] client_id;
    logic [SESSION_W-1:0]   contra_session;
    order_id_t              contra_order_id;
    logic [QTY_W-1:0]       contra_leaves;
  } event_t;

  localparam int EVENT_W = $bits(event_t);

  // ==========================================================================
  // Implied top
  // ==========================================================================

  // The best implied price of one instrument and side, as a level of its
  // band. quantity and level are zero when no implied price exists.
  typedef struct packed {
    logic [TOTAL_W-1:0] quantity;
    logic [LEVEL_W-1:0] level;
    logic               exists;
    logic               side;
    logic [INSTR_W-1:0] instrument;
  } implied_top_t;

  localparam int IMPLIED_TOP_W = $bits(implied_top_t);

  typedef struct packed {
    implied_top_t second;
    logic         two;
    implied_top_t first;
  } implied_pair_t;

  localparam int IMPLIED_PAIR_W = $bits(implied_pair_t);

  function automatic event_t implied_top_event(implied_pair_t pair, logic last);
    logic [EVENT_W-1:0] bits;
    event_t evt;
    bits = '0;
    bits[IMPLIED_PAIR_W-1:0] = pair;
    evt = event_t'(bits);
    evt.kind = EVT_IMPLIED_TOP;
    evt.last = last;
    return evt;
  endfunction

  // The fields above the pair are not part of it
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic implied_pair_t event_implied_pair(event_t evt);
    logic [EVENT_W-1:0] bits;
    bits = evt;
    return implied_pair_t'(bits[IMPLIED_PAIR_W-1:0]);
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // ==========================================================================
  // Merger order FIFO entry
  // ==========================================================================

  // Sources drain in this order: direct path, then lanes ascending.
  typedef struct packed {
    logic [SEQ_W-1:0]     seq;
    logic                 late;
    logic                 direct;
    logic [MAX_LANES-1:0] lanes;
  } order_entry_t;

  localparam int ORDER_ENTRY_W = $bits(order_entry_t);

  // ==========================================================================
  // Execution report beat
  // ==========================================================================

  typedef enum logic [3:0] {
    RPT_ACK         = 4'd1,
    RPT_REJECT      = 4'd2,
    RPT_FILL        = 4'd3,
    RPT_CANCELLED   = 4'd4,
    RPT_REPLACED    = 4'd5,
    RPT_CONTROL_ACK = 4'd6,
    RPT_MASS_ACK    = 4'd7
  } rpt_type_e;

  typedef struct packed {
    logic [3:0]             reserved;
    logic [CLIENT_ID_W-1:0] client_id;
  } rpt_client_tail_t;

  typedef struct packed {
    logic [2:0]         reserved;
    logic               implied;
    logic [QTY_W-1:0]   leaves;
    logic [PRICE_W-1:0] price;
  } rpt_fill_tail_t;

  // A fill carries price and leaves where other reports carry the client
  // order ID.
  typedef union packed {
    rpt_client_tail_t client;
    rpt_fill_tail_t   fill;
  } rpt_tail_t;

  typedef struct packed {
    rpt_tail_t            tail;         // [255:204]
    logic [QTY_W-1:0]     quantity;     // [203:188]
    order_id_t            order_id;     // [187:162]
    logic [INSTR_W-1:0]   instrument;   // [161:152]
    logic [SESSION_W-1:0] session;      // [151:140]
    logic                 aggressor;    // [139]
    logic                 side;         // [138]
    logic                 late;         // [137]
    logic [REASON_W-1:0]  reason;       // [136:132]
    logic [3:0]           rpt_type;     // [131:128]
    logic [SEQ_W-1:0]     global_seq;   // [127:64]
    logic [SEQ_W-1:0]     channel_seq;  // [63:0]
  } exec_report_t;

  // ==========================================================================
  // Market-data beat
  // ==========================================================================

  typedef enum logic [3:0] {
    MD_LEVEL     = 4'd1,
    MD_TRADE     = 4'd2,
    MD_PHASE     = 4'd3,
    MD_AUCTION   = 4'd4,
    MD_REFERENCE = 4'd5,
    MD_IMPLIED   = 4'd6
  } md_type_e;

  typedef struct packed {
    logic [11:0]        reserved;     // [255:244]
    logic               implied;      // [243]
    logic               auction;      // [242]
    logic [TOTAL_W-1:0] imbalance;    // [241:210]
    logic [1:0]         phase;        // [209:208]
    logic [TOTAL_W-1:0] quantity;     // [207:176]
    logic [PRICE_W-1:0] price;        // [175:144]
    logic [INSTR_W-1:0] instrument;   // [143:134]
    logic               side;         // [133]
    logic               late;         // [132]
    logic [3:0]         md_type;      // [131:128]
    logic [SEQ_W-1:0]   global_seq;   // [127:64]
    logic [SEQ_W-1:0]   channel_seq;  // [63:0]
  } md_update_t;

  // Implied top update, one or two tops a beat
  typedef struct packed {
    logic [17:0]      reserved;     // [255:238]
    implied_pair_t    pair;         // [237:133]
    logic             late;         // [132]
    logic [3:0]       md_type;      // [131:128]
    logic [SEQ_W-1:0] global_seq;   // [127:64]
    logic [SEQ_W-1:0] channel_seq;  // [63:0]
  } md_implied_t;

  // ==========================================================================
  // Hot-standby mirror
  // ==========================================================================

  typedef enum logic [1:0] {
    MIR_OFF     = 2'd0,
    MIR_PRIMARY = 2'd1,
    MIR_STANDBY = 2'd2
  } mir_mode_e;

  // Beat kind in TUSER; kind 0 is unknown and raises LINK_ERROR
  typedef enum logic [1:0] {
    MIR_UNKNOWN  = 2'd0,
    MIR_RECORD   = 2'd1,
    MIR_BOUNDARY = 2'd2,
    MIR_DIGEST   = 2'd3
  } mir_kind_e;

  localparam int MIR_INTERVAL_NUM_W = 32;
  localparam int MIR_BEATS_W = 16;
  localparam int MIR_INTERVAL_LOG2_W = 5;
  localparam int MIR_IDLE_W = 16;
  localparam int CRC_W = 64;

  // CRC-64/ECMA-182: no reflection, initial value and final XOR zero
  localparam logic [CRC_W-1:0] CRC64_POLY = 64'h42F0_E1EB_A9EA_3693;

  // TUSER of every mirror beat; a boundary or digest leaves the fields
  // above the kind zero
  typedef struct packed {
    logic [TS_W-1:0]   key_ts;     // [82:19]
    logic              priv_firm;  // [18]
    logic [FIRM_W-1:0] firm;       // [17:6]
    logic [PORT_W-1:0] port;       // [5:2]
    logic [1:0]        kind;       // [1:0]
  } mir_user_t;

  localparam int MIR_USER_W = $bits(mir_user_t);

  // TDATA of a boundary or digest beat. A boundary carries only interval
  // and last_seq; beat counts are taken modulo 2^MIR_BEATS_W.
  typedef struct packed {
    logic [CRC_W-1:0]              md_crc;      // [255:192]
    logic [CRC_W-1:0]              rpt_crc;     // [191:128]
    logic [SEQ_W-1:0]              last_seq;    // [127:64]
    logic [MIR_BEATS_W-1:0]        md_beats;    // [63:48]
    logic [MIR_BEATS_W-1:0]        rpt_beats;   // [47:32]
    logic [MIR_INTERVAL_NUM_W-1:0] interval;    // [31:0]
  } mir_digest_t;

  typedef struct packed {
    logic [SEQ_W-1:0]              last_seq;
    logic [MIR_INTERVAL_NUM_W-1:0] interval;
  } mir_boundary_t;

  // LINK_ERROR cause, the first one seen
  typedef enum logic [2:0] {
    LINK_NONE           = 3'd0,
    LINK_UNKNOWN_KIND   = 3'd1,
    LINK_BOUNDARY_ORDER = 3'd2,
    LINK_DIGEST_ORDER   = 3'd3,
    LINK_BOUNDARY_SEQ   = 3'd4
  } link_cause_e;

  // ==========================================================================
  // Journal
  // ==========================================================================

  localparam int JRN_PAGE_BYTES = 4096;
  localparam int JRN_RECORD_BYTES = 32;
  localparam int JRN_PAGE_RECORDS = 128;
  localparam int JRN_BURST_BEATS = 16;
  localparam int JRN_MAX_BURSTS = 8;
  localparam int JRN_BUFFER_BEATS = 128;
  localparam int JRN_PAGES_LOG2_W = 5;

  // ==========================================================================
  // AXI4 response codes
  // ==========================================================================

  localparam logic [1:0] AXI_RESP_OKAY = 2'b00;
  localparam logic [1:0] AXI_RESP_EXOKAY = 2'b01;
  localparam logic [1:0] AXI_RESP_SLVERR = 2'b10;
  localparam logic [1:0] AXI_RESP_DECERR = 2'b11;

endpackage
