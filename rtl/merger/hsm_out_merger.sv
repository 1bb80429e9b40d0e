// ============================================================================
// hsm_out_merger.sv : sequence-ordered drain of lanes into output streams
// ============================================================================

module hsm_out_merger
  import hsm_pkg::*;
#(
    parameter int NUM_LANES        = FULL_LANES,
    parameter int EVENT_FIFO_DEPTH = 16,
    parameter int ORDER_DEPTH      = ORDER_FIFO_DEPTH,
    parameter int FINISH_DEPTH     = 8
) (
    input logic               clk,
    input logic               rst_n,
          hsm_order_if.merger order,
          hsm_event_if.merger direct,
          hsm_event_if.merger lanes [NUM_LANES],
          hsm_axis_if.source  report,
          hsm_axis_if.source  md,
          hsm_mirror_if.merger mirror,
          hsm_cfg_if.merger   cfg,
          hsm_stat_if.merger  stat
);

  // ==========================================================================
  // Sizes and local types
  // ==========================================================================

  // Source 0 is the direct path and source l + 1 is lane l, so the drain
  // order is ascending source index.
  localparam int NUM_SOURCES = NUM_LANES + 1;
  localparam int EVENT_COUNT_W = $clog2(EVENT_FIFO_DEPTH + 1);
  localparam int ORDER_COUNT_W = $clog2(ORDER_DEPTH + 3);
  localparam int CHANNEL_DEPTH = 4;
  localparam int CHANNEL_COUNT_W = $clog2(CHANNEL_DEPTH + 1);
  localparam int QUEUE_DEPTH = 2;
  localparam int QUEUE_COUNT_W = $clog2(QUEUE_DEPTH + 1);

  // Report and market-data type of an event with no beat on that channel
  localparam logic [3:0] NO_BEAT = 4'd0;

  // Report queue items keep only what the two kinds of report beat use
  typedef struct packed {
    logic [SEQ_W-1:0]       seq;
    logic                   late;
    logic [3:0]             kind;
    logic                   auction;
    logic                   aggressor;
    logic [REASON_W-1:0]    reason;
    logic                   side;
    logic [INSTR_W-1:0]     instrument;
    logic [SESSION_W-1:0]   session;
    order_id_t              order_id;
    logic [QTY_W-1:0]       quantity;
    logic [QTY_W-1:0]       leaves;
    logic [PRICE_W-1:0]     price;
    logic [CLIENT_ID_W-1:0] client_id;
    logic [SESSION_W-1:0]   contra_session;
    order_id_t              contra_order_id;
    logic [QTY_W-1:0]       contra_leaves;
  } report_item_t;

  // Market-data items hold beat bits 243:133 as the beat places them. An
  // implied top lies in the same bits, so the beat is formed alike for
  // every type.
  typedef struct packed {
    logic               implied;
    logic               auction;
    logic [TOTAL_W-1:0] imbalance;
    logic [1:0]         phase;
    logic [TOTAL_W-1:0] quantity;
    logic [PRICE_W-1:0] price;
    logic [INSTR_W-1:0] instrument;
    logic               side;
  } md_fields_t;

  localparam int MD_BODY_W = $bits(md_fields_t);

  typedef struct packed {
    logic [MD_BODY_W-IMPLIED_PAIR_W-1:0] reserved;
    implied_pair_t                       pair;
  } md_top_fields_t;

  typedef union packed {
    md_fields_t     update;
    md_top_fields_t top;
  } md_body_t;

  typedef struct packed {
    logic [SEQ_W-1:0] seq;
    logic             late;
    logic [3:0]       md_type;
    md_body_t         body;
  } md_item_t;

  localparam int REPORT_ITEM_W = $bits(report_item_t);
  localparam int MD_ITEM_W = $bits(md_item_t);

  // ==========================================================================
  // Event kind decode
  // ==========================================================================

  function automatic logic [3:0] report_type(logic [3:0] kind);
    case (kind)
      EVT_ACK:         return RPT_ACK;
      EVT_REJECT:      return RPT_REJECT;
      EVT_FILL:        return RPT_FILL;
      EVT_IMPLIED:     return RPT_FILL;
      EVT_CANCELLED:   return RPT_CANCELLED;
      EVT_REPLACED:    return RPT_REPLACED;
      EVT_CONTROL_ACK: return RPT_CONTROL_ACK;
      EVT_MASS_ACK:    return RPT_MASS_ACK;
      default:         return NO_BEAT;
    endcase
  endfunction

  function automatic logic [3:0] md_type(logic [3:0] kind);
    case (kind)
      EVT_FILL:        return MD_TRADE;
      EVT_IMPLIED:     return MD_TRADE;
      EVT_LEVEL:       return MD_LEVEL;
      EVT_AUCTION:     return MD_AUCTION;
      EVT_PHASE:       return MD_PHASE;
      EVT_REFERENCE:   return MD_REFERENCE;
      EVT_IMPLIED_TOP: return MD_IMPLIED;
      default:         return NO_BEAT;
    endcase
  endfunction

  // Each item keeps only the event fields its beats use
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic report_item_t to_report_item(event_t evt, logic [SEQ_W-1:0] seq, logic late);
    report_item_t item;
    item                 = '0;
    item.seq             = seq;
    item.late            = late;
    item.kind            = evt.kind;
    item.auction         = evt.auction;
    item.aggressor       = evt.aggressor;
    item.reason          = evt.reason;
    item.side            = evt.side;
    item.instrument      = evt.instrument;
    item.session         = evt.session;
    item.order_id        = evt.order_id;
    item.quantity        = evt.quantity[QTY_W-1:0];
    item.leaves          = evt.leaves;
    item.price           = evt.price;
    item.client_id       = evt.client_id;
    item.contra_session  = evt.contra_session;
    item.contra_order_id = evt.contra_order_id;
    item.contra_leaves   = evt.contra_leaves;
    return item;
  endfunction

  function automatic md_item_t to_md_item(event_t evt, logic [SEQ_W-1:0] seq, logic late);
    md_item_t   item;
    md_fields_t fields;
    item              = '0;
    fields            = '0;
    fields.instrument = evt.instrument;
    case (evt.kind)
      EVT_FILL: begin
        fields.auction  = evt.auction;
        fields.side     = evt.side;
        fields.price    = evt.price;
        fields.quantity = evt.quantity;
      end
      EVT_IMPLIED: begin
        fields.implied  = 1'b1;
        fields.side     = evt.aggressor ? evt.side : !evt.side;
        fields.price    = evt.price;
        fields.quantity = evt.quantity;
      end
      EVT_LEVEL: begin
        fields.side     = evt.side;
        fields.price    = evt.price;
        fields.quantity = evt.quantity;
      end
      EVT_AUCTION: begin
        fields.side      = evt.side;
        fields.price     = evt.price;
        fields.quantity  = evt.quantity;
        fields.imbalance = evt.client_id[TOTAL_W-1:0];
      end
      EVT_REFERENCE: begin
        fields.price = evt.price;
      end
      EVT_PHASE: begin
        fields.phase = evt.phase;
      end
      default: ;
    endcase
    item.seq     = seq;
    item.late    = late;
    item.md_type = md_type(evt.kind);
    if (evt.kind == EVT_IMPLIED_TOP) begin
      item.body.top.pair = event_implied_pair(evt);
    end else begin
      item.body.update = fields;
    end
    return item;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // ==========================================================================
  // Order FIFO
  // ==========================================================================

  logic                             order_in_ready;
  logic                             order_out_valid;
  logic                             order_pop;
  order_entry_t                     order_head;
  logic         [ORDER_COUNT_W-1:0] order_count;
  order_entry_t                     load_entry;
  logic         [  NUM_SOURCES-1:0] head_sources;

  hsm_fifo_ram #(
      .WIDTH(ORDER_ENTRY_W),
      .DEPTH(ORDER_DEPTH)
  ) u_order_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (order.valid),
      .in_ready (order_in_ready),
      .in_data  (order.entry),
      .out_valid(order_out_valid),
      .out_ready(order_pop),
      .out_data (order_head),
      .count    (order_count)
  );

  assign order.ready  = rst_n && order_in_ready;
  assign head_sources = {load_entry.lanes[NUM_LANES-1:0], load_entry.direct};

  // ==========================================================================
  // Event FIFOs, one per source
  // ==========================================================================

  logic                       source_room [NUM_SOURCES];
  logic                       source_push [NUM_SOURCES];
  event_t                     source_in   [NUM_SOURCES];
  logic                       head_valid  [NUM_SOURCES];
  logic                       second_valid[NUM_SOURCES];
  logic                       head_pop    [NUM_SOURCES];
  logic                       second_pop  [NUM_SOURCES];
  event_t                     head_evt    [NUM_SOURCES];
  event_t                     second_evt  [NUM_SOURCES];
  logic   [EVENT_COUNT_W-1:0] source_count[NUM_SOURCES];

  assign direct.ready   = rst_n && source_room[0];
  assign source_push[0] = direct.valid && direct.ready;
  assign source_in[0]   = direct.evt;

  for (genvar l = 0; l < NUM_LANES; l++) begin : g_lane
    assign lanes[l].ready   = rst_n && source_room[l+1];
    assign source_push[l+1] = lanes[l].valid && lanes[l].ready;
    assign source_in[l+1]   = lanes[l].evt;
  end

  // The drain reads the two oldest events of a source
  for (genvar s = 0; s < NUM_SOURCES; s++) begin : g_source

    /* verilator lint_off PINCONNECTEMPTY */
    hsm_out_merger_fifo #(
        .WIDTH(EVENT_W),
        .DEPTH(EVENT_FIFO_DEPTH)
    ) u_event_fifo (
        .clk         (clk),
        .rst_n       (rst_n),
        .push_first  (source_push[s]),
        .push_second (1'b0),
        .in_first    (source_in[s]),
        .in_second   ('0),
        .room_one    (source_room[s]),
        .room_two    (),
        .valid_first (head_valid[s]),
        .valid_second(second_valid[s]),
        .out_first   (head_evt[s]),
        .out_second  (second_evt[s]),
        .pop_first   (head_pop[s]),
        .pop_second  (second_pop[s]),
        .count       (source_count[s])
    );
    /* verilator lint_on PINCONNECTEMPTY */

  end

  // ==========================================================================
  // Current order entry
  // ==========================================================================

  logic                     entry_valid;
  logic   [      SEQ_W-1:0] entry_seq;
  logic                     entry_late;
  logic   [NUM_SOURCES-1:0] entry_pending;
  logic   [NUM_SOURCES-1:0] drain_select;
  logic   [NUM_SOURCES-1:0] pending_after;
  logic                     entry_finish;
  logic                     entry_free;
  logic                     entry_load;
  logic                     gate_empty;
  logic                     finish_room;
  logic                     finish_idle;

  logic                     take;
  event_t                   take_evt;
  logic                     take_valid;
  logic                     take_report;
  logic                     take_md;
  logic                     take_second;
  event_t                   next_evt;
  logic                     next_valid;
  logic                     next_report;
  logic                     next_md;
  logic                     take_last;

  // Lowest pending source
  always_comb begin
    drain_select = '0;
    for (int s = NUM_SOURCES - 1; s >= 0; s--) begin
      if (entry_pending[s]) begin
        drain_select    = '0;
        drain_select[s] = 1'b1;
      end
    end
  end

  assign pending_after = entry_pending & ~drain_select;

  // An entry with no source left finishes without a take, so a malformed
  // entry cannot stall the drain.
  assign entry_finish  = entry_valid &&
      ((take && take_last && (pending_after == '0)) || (entry_pending == '0));
  assign entry_free = (!entry_valid || entry_finish) && finish_room;

  hsm_out_merger_gate u_gate (
      .clk       (clk),
      .rst_n     (rst_n),
      .gate      (mirror.gate),
      .taken_seq (mirror.taken_seq),
      .head_valid(order_out_valid),
      .head      (order_head),
      .head_pop  (order_pop),
      .entry_free(entry_free),
      .entry_load(entry_load),
      .entry     (load_entry),
      .empty     (gate_empty)
  );

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      entry_valid   <= 1'b0;
      entry_pending <= '0;
    end else begin
      if (entry_load || entry_finish) begin
        entry_valid <= entry_load;
      end
      if (entry_load) begin
        entry_pending <= head_sources;
      end else if (take && take_last) begin
        entry_pending <= pending_after;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (entry_load) begin
      entry_seq  <= load_entry.seq;
      entry_late <= load_entry.late;
    end
  end

  // ==========================================================================
  // Event selection
  // ==========================================================================

  logic report_room_one;
  logic report_room_two;
  logic md_room_one;
  logic md_room_two;

  always_comb begin
    take_evt   = '0;
    take_valid = 1'b0;
    next_evt   = '0;
    next_valid = 1'b0;
    for (int s = 0; s < NUM_SOURCES; s++) begin
      take_evt   = take_evt | (drain_select[s] ? head_evt[s] : '0);
      take_valid = take_valid | (drain_select[s] && head_valid[s]);
      next_evt   = next_evt | (drain_select[s] ? second_evt[s] : '0);
      next_valid = next_valid | (drain_select[s] && second_valid[s]);
    end
  end

  assign take_report = report_type(take_evt.kind) != NO_BEAT;
  assign take_md = md_type(take_evt.kind) != NO_BEAT;
  assign next_report = report_type(next_evt.kind) != NO_BEAT;
  assign next_md = md_type(next_evt.kind) != NO_BEAT;

  // Events with no output (NONE end marks) are taken like the others
  assign take = entry_valid && take_valid && (report_room_one || !take_report) &&
      (md_room_one || !take_md);

  // A second event of the same source goes along when the first is not its
  // end mark and both channel queues have room for the pair. One event a
  // cycle falls short of the mean of about 2.3 events a message.
  assign take_second = take && !take_evt.last && next_valid &&
      ((take_report && next_report) ? report_room_two : (report_room_one || !next_report)) &&
      ((take_md && next_md) ? md_room_two : (md_room_one || !next_md));

  assign take_last = take_second ? next_evt.last : take_evt.last;

  for (genvar s = 0; s < NUM_SOURCES; s++) begin : g_pop
    assign head_pop[s]   = take && drain_select[s];
    assign second_pop[s] = take_second && drain_select[s];
  end

  // ==========================================================================
  // Channel queues
  // ==========================================================================

  report_item_t                       report_in_first;
  report_item_t                       report_in_second;
  report_item_t                       report_item;
  logic                               report_push_first;
  logic                               report_push_second;
  logic                               report_item_valid;
  logic                               report_item_pop;
  logic         [CHANNEL_COUNT_W-1:0] report_queue_count;
  md_item_t                           md_in_first;
  md_item_t                           md_in_second;
  md_item_t                           md_item;
  logic                               md_push_first;
  logic                               md_push_second;
  logic                               md_item_valid;
  logic                               md_item_pop;
  logic         [CHANNEL_COUNT_W-1:0] md_queue_count;

  // The older event of a pair takes the first queue entry
  assign report_push_first = (take && take_report) || (take_second && next_report);
  assign report_push_second = take && take_report && take_second && next_report;
  assign report_in_first = to_report_item(take_report ? take_evt : next_evt, entry_seq, entry_late);
  assign report_in_second = to_report_item(next_evt, entry_seq, entry_late);

  assign md_push_first = (take && take_md) || (take_second && next_md);
  assign md_push_second = take && take_md && take_second && next_md;
  assign md_in_first = to_md_item(take_md ? take_evt : next_evt, entry_seq, entry_late);
  assign md_in_second = to_md_item(next_evt, entry_seq, entry_late);

  /* verilator lint_off PINCONNECTEMPTY */
  hsm_out_merger_fifo #(
      .WIDTH(REPORT_ITEM_W),
      .DEPTH(CHANNEL_DEPTH)
  ) u_report_queue (
      .clk         (clk),
      .rst_n       (rst_n),
      .push_first  (report_push_first),
      .push_second (report_push_second),
      .in_first    (report_in_first),
      .in_second   (report_in_second),
      .room_one    (report_room_one),
      .room_two    (report_room_two),
      .valid_first (report_item_valid),
      .valid_second(),
      .out_first   (report_item),
      .out_second  (),
      .pop_first   (report_item_pop),
      .pop_second  (1'b0),
      .count       (report_queue_count)
  );

  hsm_out_merger_fifo #(
      .WIDTH(MD_ITEM_W),
      .DEPTH(CHANNEL_DEPTH)
  ) u_md_queue (
      .clk         (clk),
      .rst_n       (rst_n),
      .push_first  (md_push_first),
      .push_second (md_push_second),
      .in_first    (md_in_first),
      .in_second   (md_in_second),
      .room_one    (md_room_one),
      .room_two    (md_room_two),
      .valid_first (md_item_valid),
      .valid_second(),
      .out_first   (md_item),
      .out_second  (),
      .pop_first   (md_item_pop),
      .pop_second  (1'b0),
      .count       (md_queue_count)
  );
  /* verilator lint_on PINCONNECTEMPTY */

  // ==========================================================================
  // Report beats
  // ==========================================================================

  logic                             report_out_ready;
  logic                             report_out_valid;
  logic                             report_valid;
  logic                             report_ready;
  logic         [       BEAT_W-1:0] report_out_data;
  logic                             report_out_fill_mark;
  logic                             report_fill_mark;
  logic         [QUEUE_COUNT_W-1:0] report_out_count;
  logic                             report_beat_push;
  logic                             report_resting;
  logic                             report_is_fill;
  logic                             report_is_implied;
  logic         [        SEQ_W-1:0] report_channel_seq;
  exec_report_t                     report_beat;

  assign report_is_fill    = report_item.kind == EVT_FILL;
  assign report_is_implied = report_item.kind == EVT_IMPLIED;
  assign report_beat_push  = report_item_valid && report_out_ready;
  assign report_item_pop   = report_beat_push && (!report_is_fill || report_resting);

  // A fill gives the aggressor beat, then the resting beat. An uncross fill
  // gives the bid, then the offer.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      report_resting <= 1'b0;
    end else if (report_beat_push && report_is_fill) begin
      report_resting <= !report_resting;
    end
  end

  always_comb begin
    report_item_t evt;
    logic         has_order;
    logic         has_client;

    evt                     = report_item;
    has_order               = evt.kind inside {EVT_ACK, EVT_REJECT, EVT_CANCELLED, EVT_REPLACED};
    has_client              = !(evt.kind inside {EVT_FILL, EVT_IMPLIED});

    report_beat             = '0;
    report_beat.channel_seq = report_channel_seq;
    report_beat.global_seq  = evt.seq;
    report_beat.late        = evt.late;
    report_beat.rpt_type    = report_type(evt.kind);
    report_beat.session     = evt.session;

    if (evt.kind != EVT_MASS_ACK) begin
      report_beat.instrument = evt.instrument;
    end
    if (has_client) begin
      report_beat.tail.client.client_id = evt.client_id;
    end
    if (evt.kind inside {EVT_REJECT, EVT_CANCELLED}) begin
      report_beat.reason = evt.reason;
    end
    if (has_order) begin
      report_beat.side     = evt.side;
      report_beat.order_id = evt.order_id;
      report_beat.quantity = evt.quantity;
    end

    if (report_is_fill) begin
      report_beat.quantity        = evt.quantity;
      report_beat.tail.fill.price = evt.price;
      if (report_resting) begin
        report_beat.session          = evt.contra_session;
        report_beat.side             = !evt.side;
        report_beat.order_id         = evt.contra_order_id;
        report_beat.tail.fill.leaves = evt.contra_leaves;
      end else begin
        report_beat.aggressor        = !evt.auction;
        report_beat.side             = evt.side;
        report_beat.order_id         = evt.order_id;
        report_beat.tail.fill.leaves = evt.leaves;
      end
    end

    // Each order of an implied fill has an event of its own
    if (report_is_implied) begin
      report_beat.aggressor         = evt.aggressor;
      report_beat.side              = evt.side;
      report_beat.order_id          = evt.order_id;
      report_beat.quantity          = evt.quantity;
      report_beat.tail.fill.price   = evt.price;
      report_beat.tail.fill.leaves  = evt.leaves;
      report_beat.tail.fill.implied = 1'b1;
    end
  end

  hsm_count64 u_report_count (
      .clk  (clk),
      .rst_n(rst_n),
      .step (report_beat_push),
      .value(report_channel_seq)
  );

  // The beat that the fill counter counts carries a mark beside it, because
  // both beats of an uncross fill have aggressor 0. An implied fill is
  // counted on the report of its aggressor.
  assign report_fill_mark = (report_is_fill && !report_resting) ||
      (report_is_implied && report_item.aggressor);

  hsm_fifo_flop #(
      .WIDTH(BEAT_W + 1),
      .DEPTH(QUEUE_DEPTH)
  ) u_report_out (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (report_beat_push),
      .in_ready (report_out_ready),
      .in_data  ({report_fill_mark, report_beat}),
      .out_valid(report_out_valid),
      .out_ready(report_ready),
      .out_data ({report_out_fill_mark, report_out_data}),
      .count    (report_out_count)
  );

  assign report_valid  = rst_n && report_out_valid;
  assign report_ready  = report.tready;
  assign report.tvalid = report_valid;
  assign report.tdata  = report_out_data;
  assign report.tlast  = 1'b1;

  // ==========================================================================
  // Market-data beats
  // ==========================================================================

  logic                           md_out_ready;
  logic                           md_out_valid;
  logic                           md_valid;
  logic                           md_ready;
  logic       [       BEAT_W-1:0] md_out_data;
  logic       [QUEUE_COUNT_W-1:0] md_out_count;
  logic                           md_beat_push;
  logic       [        SEQ_W-1:0] md_channel_seq;
  md_update_t                     md_beat;

  assign md_beat_push = md_item_valid && md_out_ready;
  assign md_item_pop  = md_beat_push;

  always_comb begin
    md_beat             = '0;
    md_beat.channel_seq = md_channel_seq;
    md_beat.global_seq  = md_item.seq;
    md_beat.late        = md_item.late;
    md_beat.md_type     = md_item.md_type;
    md_beat.implied     = md_item.body.update.implied;
    md_beat.auction     = md_item.body.update.auction;
    md_beat.imbalance   = md_item.body.update.imbalance;
    md_beat.phase       = md_item.body.update.phase;
    md_beat.quantity    = md_item.body.update.quantity;
    md_beat.price       = md_item.body.update.price;
    md_beat.instrument  = md_item.body.update.instrument;
    md_beat.side        = md_item.body.update.side;
  end

  hsm_count64 u_md_count (
      .clk  (clk),
      .rst_n(rst_n),
      .step (md_beat_push),
      .value(md_channel_seq)
  );

  hsm_fifo_flop #(
      .WIDTH(BEAT_W),
      .DEPTH(QUEUE_DEPTH)
  ) u_md_out (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (md_beat_push),
      .in_ready (md_out_ready),
      .in_data  (md_beat),
      .out_valid(md_out_valid),
      .out_ready(md_ready),
      .out_data (md_out_data),
      .count    (md_out_count)
  );

  assign md_valid  = rst_n && md_out_valid;
  assign md_ready  = md.tready;
  assign md.tvalid = md_valid;
  assign md.tdata  = md_out_data;
  assign md.tlast  = 1'b1;

  // ==========================================================================
  // Counter strobes
  // ==========================================================================

  // Only the type and reason bits of the sent beat are counted
  /* verilator lint_off UNUSEDSIGNAL */
  exec_report_t report_sent;
  /* verilator lint_on UNUSEDSIGNAL */
  logic         report_handshake;
  logic         md_handshake;

  assign report_sent      = report_out_data;
  assign report_handshake = report_valid && report_ready;
  assign md_handshake     = md_valid && md_ready;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      stat.report    <= 1'b0;
      stat.reject    <= 1'b0;
      stat.fill      <= 1'b0;
      stat.md_update <= 1'b0;
    end else begin
      if (stat.report != report_handshake) begin
        stat.report <= report_handshake;
      end
      if (stat.reject != (report_handshake && (report_sent.rpt_type == RPT_REJECT))) begin
        stat.reject <= report_handshake && (report_sent.rpt_type == RPT_REJECT);
      end
      if (stat.fill != (report_handshake && report_out_fill_mark)) begin
        stat.fill <= report_handshake && report_out_fill_mark;
      end
      if (stat.md_update != md_handshake) begin
        stat.md_update <= md_handshake;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (report_handshake && (report_sent.rpt_type == RPT_REJECT)) begin
      stat.reject_reason <= report_sent.reason;
    end
  end

  // ==========================================================================
  // Idle status
  // ==========================================================================

  logic sources_empty;
  logic merger_empty;

  always_comb begin
    sources_empty = 1'b1;
    for (int s = 0; s < NUM_SOURCES; s++) begin
      sources_empty = sources_empty && (source_count[s] == '0);
    end
  end

  assign merger_empty = (order_count == '0) && gate_empty && !entry_valid && sources_empty &&
      (report_queue_count == '0) && (md_queue_count == '0) &&
      (report_out_count == '0) && (md_out_count == '0) && finish_idle;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      cfg.merger_idle <= 1'b1;
    end else if (cfg.merger_idle != merger_empty) begin
      cfg.merger_idle <= merger_empty;
    end
  end

  // ==========================================================================
  // Finished messages
  // ==========================================================================

  // A fill item gives two report beats, every other item one
  logic [2:0] report_beats_first;
  logic [2:0] report_beats_second;
  logic [2:0] report_beats;
  logic [1:0] md_beats;

  assign report_beats_first  = (report_in_first.kind == EVT_FILL) ? 3'd2 : 3'd1;
  assign report_beats_second = (report_in_second.kind == EVT_FILL) ? 3'd2 : 3'd1;
  assign report_beats        = (report_push_first ? report_beats_first : 3'd0) +
      (report_push_second ? report_beats_second : 3'd0);
  assign md_beats            = {1'b0, md_push_first} + {1'b0, md_push_second};

  hsm_out_merger_finish #(
      .DEPTH(FINISH_DEPTH)
  ) u_finish (
      .clk           (clk),
      .rst_n         (rst_n),
      .entry_load    (entry_load),
      .entry_finish  (entry_finish),
      .entry_seq     (entry_seq),
      .report_beats  (report_beats),
      .md_beats      (md_beats),
      .report_taken  (report_handshake),
      .md_taken      (md_handshake),
      .room          (finish_room),
      .idle          (finish_idle),
      .finished_valid(mirror.finished_valid),
      .finished_seq  (mirror.finished_seq)
  );

endmodule
