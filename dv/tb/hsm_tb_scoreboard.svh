// ============================================================================
// hsm_tb_scoreboard.svh : journal assembly, stream comparison, coverage
// ============================================================================

// ----------------------------------------------------------------------------
// Field names for mismatch reports
// ----------------------------------------------------------------------------
function automatic string report_diff(report_t got, report_t want);
  string text = "";
  if (got.channel_seq !== want.channel_seq) text = {text, $sformatf(" channel_seq %0d/%0d", got.channel_seq, want.channel_seq)};
  if (got.global_seq !== want.global_seq) text = {text, $sformatf(" global_seq %0d/%0d", got.global_seq, want.global_seq)};
  if (got.kind !== want.kind) text = {text, $sformatf(" type %0d/%0d", got.kind, want.kind)};
  if (got.reason !== want.reason) text = {text, $sformatf(" reason %0d/%0d", got.reason, want.reason)};
  if (got.late !== want.late) text = {text, $sformatf(" late %0b/%0b", got.late, want.late)};
  if (got.side !== want.side) text = {text, $sformatf(" side %0b/%0b", got.side, want.side)};
  if (got.aggressor !== want.aggressor) text = {text, $sformatf(" aggressor %0b/%0b", got.aggressor, want.aggressor)};
  if (got.session !== want.session) text = {text, $sformatf(" session %0h/%0h", got.session, want.session)};
  if (got.instrument !== want.instrument) text = {text, $sformatf(" instrument %0d/%0d", got.instrument, want.instrument)};
  if (got.order_id !== want.order_id) text = {text, $sformatf(" order_id %0h/%0h", got.order_id, want.order_id)};
  if (got.quantity !== want.quantity) text = {text, $sformatf(" quantity %0d/%0d", got.quantity, want.quantity)};
  if (got.tail !== want.tail) text = {text, $sformatf(" client_id/price+leaves %0h/%0h", got.tail, want.tail)};
  if (got.implied !== want.implied) text = {text, $sformatf(" implied %0b/%0b", got.implied, want.implied)};
  if (got.reserved !== want.reserved) text = {text, $sformatf(" reserved %0h/%0h", got.reserved, want.reserved)};
  return text;
endfunction

function automatic string top_diff(string name, implied_top_t got, implied_top_t want);
  string text = "";
  if (got.instrument !== want.instrument)
    text = {text, $sformatf(" %s instrument %0d/%0d", name, got.instrument, want.instrument)};
  if (got.side !== want.side) text = {text, $sformatf(" %s side %0b/%0b", name, got.side, want.side)};
  if (got.exists !== want.exists) text = {text, $sformatf(" %s exists %0b/%0b", name, got.exists, want.exists)};
  if (got.level !== want.level) text = {text, $sformatf(" %s level %0d/%0d", name, got.level, want.level)};
  if (got.quantity !== want.quantity)
    text = {text, $sformatf(" %s quantity %0d/%0d", name, got.quantity, want.quantity)};
  return text;
endfunction

// Implied top beats share only the header with the other update types
function automatic string implied_diff(md_t got_update, md_t want_update);
  md_implied_t got = md_implied_t'(got_update);
  md_implied_t want = md_implied_t'(want_update);
  string text = "";
  if (got.channel_seq !== want.channel_seq) text = {text, $sformatf(" channel_seq %0d/%0d", got.channel_seq, want.channel_seq)};
  if (got.global_seq !== want.global_seq) text = {text, $sformatf(" global_seq %0d/%0d", got.global_seq, want.global_seq)};
  if (got.kind !== want.kind) text = {text, $sformatf(" type %0d/%0d", got.kind, want.kind)};
  if (got.late !== want.late) text = {text, $sformatf(" late %0b/%0b", got.late, want.late)};
  if (got.pair.two !== want.pair.two) text = {text, $sformatf(" two %0b/%0b", got.pair.two, want.pair.two)};
  text = {text, top_diff("first", got.pair.first, want.pair.first)};
  text = {text, top_diff("second", got.pair.second, want.pair.second)};
  if (got.reserved !== want.reserved) text = {text, $sformatf(" reserved %0h/%0h", got.reserved, want.reserved)};
  return text;
endfunction

function automatic string top_text(implied_top_t top);
  return $sformatf("instrument %0d side %0b exists %0b level %0d quantity %0d", top.instrument, top.side, top.exists,
                   top.level, top.quantity);
endfunction

function automatic string md_text(md_t update);
  md_implied_t beat = md_implied_t'(update);
  if (update.kind !== 4'(MD_IMPLIED))
    return $sformatf("type %0d seq %0d instrument %0d side %0b price %0d quantity %0d implied %0b", update.kind,
                     update.global_seq, update.instrument, update.side, $signed(update.price), update.quantity,
                     update.implied);
  return $sformatf("implied tops seq %0d (%s)%s", beat.global_seq, top_text(beat.pair.first),
                   beat.pair.two ? $sformatf(" (%s)", top_text(beat.pair.second)) : "");
endfunction

function automatic string md_diff(md_t got, md_t want);
  string text = "";
  if (got.kind === 4'(MD_IMPLIED) || want.kind === 4'(MD_IMPLIED)) begin
    if (got.kind === want.kind) return implied_diff(got, want);
    return $sformatf(" got %s, expected %s", md_text(got), md_text(want));
  end
  if (got.channel_seq !== want.channel_seq) text = {text, $sformatf(" channel_seq %0d/%0d", got.channel_seq, want.channel_seq)};
  if (got.global_seq !== want.global_seq) text = {text, $sformatf(" global_seq %0d/%0d", got.global_seq, want.global_seq)};
  if (got.kind !== want.kind) text = {text, $sformatf(" type %0d/%0d", got.kind, want.kind)};
  if (got.late !== want.late) text = {text, $sformatf(" late %0b/%0b", got.late, want.late)};
  if (got.side !== want.side) text = {text, $sformatf(" side %0b/%0b", got.side, want.side)};
  if (got.instrument !== want.instrument) text = {text, $sformatf(" instrument %0d/%0d", got.instrument, want.instrument)};
  if (got.price !== want.price) text = {text, $sformatf(" price %0d/%0d", $signed(got.price), $signed(want.price))};
  if (got.quantity !== want.quantity) text = {text, $sformatf(" quantity %0d/%0d", got.quantity, want.quantity)};
  if (got.phase !== want.phase) text = {text, $sformatf(" phase %0d/%0d", got.phase, want.phase)};
  if (got.imbalance !== want.imbalance) text = {text, $sformatf(" imbalance %0d/%0d", got.imbalance, want.imbalance)};
  if (got.auction !== want.auction) text = {text, $sformatf(" auction %0b/%0b", got.auction, want.auction)};
  if (got.implied !== want.implied) text = {text, $sformatf(" implied %0b/%0b", got.implied, want.implied)};
  if (got.reserved !== want.reserved) text = {text, $sformatf(" reserved %0h/%0h", got.reserved, want.reserved)};
  return text;
endfunction

// ----------------------------------------------------------------------------
// Coverage
// ----------------------------------------------------------------------------
class hsm_tb_coverage;
  int message_kind;
  int reject_reason;
  int cancel_reason;
  int phase;
  int fills;
  int levels;
  int port;
  int channel;
  bit auction_cross;
  bit auction_side;

  // Corner cases, sampled by the models and the reset monitor
  int stp_mode;
  int stp_position;
  int sweep_levels;
  int fok_outcome;
  bit fok_hidden;
  int lookup_outcome;
  int slot_source;
  int release_lag;
  int kill_source;
  bit kill_throttled;
  int throttle_kind;
  int price_rule;
  int reference_place;
  bit reset_ports;
  bit reset_outputs;
  bit reset_journal;

  // Implied matching
  int implied_role;
  bit implied_side;
  int implied_stp_mode;
  int implied_stp_heads;
  bit top_two;
  bit top_exists;
  int implied_tie;
  int top_cause;
  int table_status;

  covergroup message_cg;
    kind_cp: coverpoint message_kind {
      bins add = {MSG_ADD};
      bins cancel = {MSG_CANCEL};
      bins replace = {MSG_REPLACE};
      bins mass_cancel = {MSG_MASS_CANCEL};
      bins heartbeat = {MSG_HEARTBEAT};
      bins control = {MSG_CONTROL};
      bins unknown = {0, [7:15]};
    }
  endgroup

  covergroup reject_cg;
    reason_cp: coverpoint reject_reason {
      bins reason[] = {[1:20]};
    }
  endgroup

  covergroup cancel_cg;
    reason_cp: coverpoint cancel_reason {
      bins reason[] = {[1:7]};
    }
  endgroup

  covergroup phase_cg;
    phase_cp: coverpoint phase {
      bins phase[] = {[0:3]};
    }
  endgroup

  covergroup fill_cg;
    fills_cp: coverpoint fills {
      bins none = {0};
      bins one = {1};
      bins few = {[2:4]};
      bins many = {[5:$]};
    }
    levels_cp: coverpoint levels {
      bins none = {0};
      bins one = {1};
      bins several = {[2:15]};
      bins deep = {[16:255]};
      bins all = {256};
    }
  endgroup

  covergroup auction_cg;
    cross_cp: coverpoint auction_cross {
      bins none = {0};
      bins volume = {1};
    }
    side_cp: coverpoint auction_side iff (auction_cross) {
      bins bid = {0};
      bins offer = {1};
    }
  endgroup

  covergroup port_full_cg;
    port_cp: coverpoint port {
      bins port[] = {[0:15]};
    }
  endgroup

  covergroup backpressure_cg;
    channel_cp: coverpoint channel {
      bins report = {0};
      bins market_data = {1};
      bins journal_aw = {2};
      bins journal_w = {3};
    }
  endgroup

  covergroup sweep_stp_cg;
    mode_cp: coverpoint stp_mode {
      bins aggressor = {STP_AGGRESSOR};
      bins resting = {STP_RESTING};
      bins both = {STP_BOTH};
    }
    position_cp: coverpoint stp_position {
      bins first = {STP_FIRST_LEVEL};
      bins inner = {STP_INNER_LEVEL};
      bins last = {STP_LAST_LEVEL};
    }
    levels_cp: coverpoint sweep_levels iff (stp_position == STP_INNER_LEVEL) {
      bins several = {[3:255]};
      bins all = {256};
    }
  endgroup

  covergroup fok_cg;
    outcome_cp: coverpoint fok_outcome {
      bins shortfall = {FOK_SHORT};
      bins exact = {FOK_EXACT};
      bins surplus = {FOK_OVER};
    }
    hidden_cp: coverpoint fok_hidden {
      bins visible = {0};
      bins hidden = {1};
    }
    outcome_x_hidden: cross outcome_cp, hidden_cp;
  endgroup

  covergroup lookup_cg;
    outcome_cp: coverpoint lookup_outcome {
      bins found = {LOOKUP_FOUND};
      bins transient = {LOOKUP_TRANSIENT};
      bins beyond = {LOOKUP_BEYOND};
      bins empty = {LOOKUP_EMPTY};
      bins stale = {LOOKUP_STALE};
    }
  endgroup

  covergroup slot_cg;
    source_cp: coverpoint slot_source {
      bins fresh = {SLOT_FRESH};
      bins free_queue = {SLOT_FREE_QUEUE};
      bins exhausted = {SLOT_EXHAUSTED};
    }
  endgroup

  covergroup release_cg;
    lag_cp: coverpoint release_lag {
      bins skew = {LAG_SKEW};
      bins stopped = {LAG_STOPPED};
    }
  endgroup

  covergroup kill_cg;
    source_cp: coverpoint kill_source {
      bins in_band = {0};
      bins by_register = {1};
    }
    throttled_cp: coverpoint kill_throttled {
      bins clean = {0};
      bins throttled = {1};
    }
    source_x_throttled: cross source_cp, throttled_cp;
  endgroup

  covergroup throttle_cg;
    kind_cp: coverpoint throttle_kind {
      bins add = {MSG_ADD};
      bins cancel = {MSG_CANCEL};
      bins replace = {MSG_REPLACE};
      bins mass_cancel = {MSG_MASS_CANCEL};
      bins control = {MSG_CONTROL};
      bins kill = {THROTTLED_KILL};
    }
  endgroup

  covergroup price_rule_cg;
    rule_cp: coverpoint price_rule {
      bins none = {RULE_NONE};
      bins volume = {RULE_VOLUME};
      bins imbalance = {RULE_IMBALANCE};
      bins reference = {RULE_REFERENCE};
    }
    reference_cp: coverpoint reference_place iff (price_rule == RULE_REFERENCE) {
      bins below_band = {REF_BELOW_BAND};
      bins below_range = {REF_BELOW_RANGE};
      bins in_range = {REF_IN_RANGE};
      bins above_range = {REF_ABOVE_RANGE};
      bins above_band = {REF_ABOVE_BAND};
    }
  endgroup

  covergroup reset_cg;
    ports_cp: coverpoint reset_ports {
      bins idle = {0};
      bins busy = {1};
    }
    outputs_cp: coverpoint reset_outputs {
      bins idle = {0};
      bins busy = {1};
    }
    journal_cp: coverpoint reset_journal {
      bins idle = {0};
      bins busy = {1};
    }
  endgroup

  covergroup implied_fill_cg;
    role_cp: coverpoint implied_role {
      bins spread = {0};
      bins front = {1};
      bins back = {2};
    }
    side_cp: coverpoint implied_side {
      bins buy = {0};
      bins sell = {1};
    }
    role_x_side: cross role_cp, side_cp;
  endgroup

  covergroup implied_stp_cg;
    mode_cp: coverpoint implied_stp_mode {
      bins aggressor = {STP_AGGRESSOR};
      bins resting = {STP_RESTING};
      bins both = {STP_BOTH};
    }
    heads_cp: coverpoint implied_stp_heads {
      bins source_a = {1};
      bins source_b = {2};
      bins both = {3};
    }
    mode_x_heads: cross mode_cp, heads_cp;
  endgroup

  covergroup implied_top_cg;
    two_cp: coverpoint top_two {
      bins one = {0};
      bins two = {1};
    }
    exists_cp: coverpoint top_exists {
      bins none = {0};
      bins price = {1};
    }
  endgroup

  covergroup implied_tie_cg;
    tie_cp: coverpoint implied_tie {
      bins real_first = {TIE_REAL_IMPLIED};
      bins lower_spread = {TIE_TWO_IMPLIED};
    }
  endgroup

  covergroup top_cause_cg;
    cause_cp: coverpoint top_cause {
      bins message = {TOP_MESSAGE};
      bins barrier = {TOP_BARRIER};
      bins mass_cancel = {TOP_MASS_CANCEL};
      bins kill = {TOP_KILL};
    }
  endgroup

  // SLOTS needs a lane of more than 64 instruments, which only the
  // full-size build has, and make coverage leaves that build out. The
  // router bench covers it in a covergroup of its own.
  covergroup table_refusal_cg;
    status_cp: coverpoint table_status {
      bins running = {TBL_RUNNING};
      bins legs = {TBL_LEGS};
      bins leg_full = {TBL_LEG_FULL};
      bins same_legs = {TBL_SAME_LEGS};
      bins locked = {TBL_LOCKED};
      bins open = {TBL_OPEN};
    }
  endgroup

  function new();
    implied_tie_cg = new();
    top_cause_cg = new();
    table_refusal_cg = new();
    implied_fill_cg = new();
    implied_stp_cg = new();
    implied_top_cg = new();
    message_cg = new();
    reject_cg = new();
    cancel_cg = new();
    phase_cg = new();
    fill_cg = new();
    auction_cg = new();
    port_full_cg = new();
    backpressure_cg = new();
    sweep_stp_cg = new();
    fok_cg = new();
    lookup_cg = new();
    slot_cg = new();
    release_cg = new();
    kill_cg = new();
    throttle_cg = new();
    price_rule_cg = new();
    reset_cg = new();
  endfunction

  function void sample_message(int kind);
    message_kind = kind;
    message_cg.sample();
  endfunction

  function void sample_report(report_t report);
    if (report.kind == RPT_REJECT) begin
      reject_reason = int'(report.reason);
      reject_cg.sample();
    end
    if (report.kind == RPT_CANCELLED) begin
      cancel_reason = int'(report.reason);
      cancel_cg.sample();
    end
  endfunction

  function void sample_md(md_t update);
    if (update.kind == MD_PHASE) begin
      phase = int'(update.phase);
      phase_cg.sample();
    end
    if (update.kind == MD_AUCTION) begin
      auction_cross = update.quantity != 0;
      auction_side = update.side;
      auction_cg.sample();
    end
    if (update.kind == MD_IMPLIED) begin
      md_implied_t beat = md_implied_t'(update);
      top_two = beat.pair.two;
      top_exists = beat.pair.first.exists;
      implied_top_cg.sample();
    end
  endfunction

  function void sample_implied_fill(int role, bit side);
    implied_role = role;
    implied_side = side;
    implied_fill_cg.sample();
  endfunction

  function void sample_implied_stp(int mode, bit source_a, bit source_b);
    implied_stp_mode = mode;
    implied_stp_heads = int'(source_a) + 2 * int'(source_b);
    implied_stp_cg.sample();
  endfunction

  function void sample_implied_tie(int tie);
    implied_tie = tie;
    implied_tie_cg.sample();
  endfunction

  function void sample_top_cause(int cause);
    top_cause = cause;
    top_cause_cg.sample();
  endfunction

  function void sample_table_refusal(int status);
    table_status = status;
    table_refusal_cg.sample();
  endfunction

  function void sample_fills(int fill_count, int level_count);
    fills = fill_count;
    levels = level_count;
    fill_cg.sample();
  endfunction

  function void sample_port_full(int full_port);
    port = full_port;
    port_full_cg.sample();
  endfunction

  function void sample_backpressure(int stalled_channel);
    channel = stalled_channel;
    backpressure_cg.sample();
  endfunction
  function void sample_stp(int mode, int position, int levels);
    stp_mode = mode;
    stp_position = position;
    sweep_levels = levels;
    sweep_stp_cg.sample();
  endfunction

  function void sample_fok(int outcome, bit hidden);
    fok_outcome = outcome;
    fok_hidden = hidden;
    fok_cg.sample();
  endfunction

  function void sample_lookup(int outcome);
    lookup_outcome = outcome;
    lookup_cg.sample();
  endfunction

  function void sample_slot(int source);
    slot_source = source;
    slot_cg.sample();
  endfunction

  function void sample_release(int lag);
    release_lag = lag;
    release_cg.sample();
  endfunction

  function void sample_kill(int source, bit throttled);
    kill_source = source;
    kill_throttled = throttled;
    kill_cg.sample();
  endfunction

  function void sample_throttle(int kind);
    throttle_kind = kind;
    throttle_cg.sample();
  endfunction

  function void sample_price_rule(int rule, int place);
    price_rule = rule;
    reference_place = place;
    price_rule_cg.sample();
  endfunction

  function void sample_reset(bit ports, bit outputs, bit journal);
    reset_ports = ports;
    reset_outputs = outputs;
    reset_journal = journal;
    reset_cg.sample();
  endfunction
endclass

// ----------------------------------------------------------------------------
// Journal assembly from completed bursts
// ----------------------------------------------------------------------------
class hsm_tb_journal_monitor;
  hsm_tb_config config_;
  logic [255:0] records[longint];
  longint next_free;
  int bursts;
  int errors;

  function new(hsm_tb_config config_);
    this.config_ = config_;
  endfunction

  function void reset();
    records.delete();
    next_free = 0;
  endfunction

  function void take(burst_t burst, longint consumer);
    longint ring = config_.ring_records();
    bursts++;
    foreach (burst.data[i]) begin
      longint index = (burst.address - config_.jrn_base) / 32 + i;
      longint record;
      if (burst.address < config_.jrn_base || index >= ring) begin
        $error("journal: address %0h outside the ring", burst.address + i * 32);
        errors++;
        continue;
      end
      record = (next_free / ring) * ring + index;
      if (record < next_free) record += ring;
      while (records.exists(record)) record += ring;
      if (record >= consumer + ring) begin
        $error("journal: record %0d written while the consumer pointer is %0d", record, consumer);
        errors++;
      end
      records[record] = burst.data[i];
      while (records.exists(next_free)) next_free++;
    end
  endfunction

  function void stream(ref logic [255:0] out[$]);
    out.delete();
    for (longint n = 0; n < next_free; n++) out.push_back(records[n]);
    foreach (records[n]) if (n > next_free) begin
      $error("journal: record %0d written but record %0d missing", n, next_free);
      errors++;
      break;
    end
  endfunction
endclass
