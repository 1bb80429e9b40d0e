// ============================================================================
// hsm_tb_sequencer_model.svh : ingress checks, ordering keys and release check
// ============================================================================

typedef class hsm_tb_coverage;

// One instrument table entry as software writes it. front and back are the
// legs of a spread, -1 for an outright.
typedef struct {
  bit configured;
  int lane;
  int local_index;
  int base;
  int reference;
  int phase;
  int kind;
  int front;
  int back;
} table_entry_t;

// ----------------------------------------------------------------------------
// Tables and register settings shared by the models
// ----------------------------------------------------------------------------
class hsm_tb_config;
  int num_lanes        = 1;
  int lane_instruments = 64;
  int lane_slots       = 4096;
  bit lane_enabled[MAX_LANES];
  int port_enable_mask = 16'hFFFF;
  int hold_window      = 500;
  int max_quantity     = 65535;
  longint seq_base     = 0;
  longint jrn_base     = 64'h10_0000;
  int jrn_pages_log2   = 4;
  int jrn_idle_flush   = 32;
  longint jrn_consumer = 64'h4000_0000_0000_0000;

  // Session table
  bit sess_configured[4096];
  bit sess_enabled[4096];
  bit sess_killed[4096];
  int sess_firm[4096];
  bit sess_priv_control[4096];
  bit sess_priv_firm[4096];
  int sess_interval[4096];
  int sess_depth[4096];
  logic [63:0] sess_tat[4096];

  // Instrument table
  bit instr_configured[INSTRUMENTS];
  int instr_lane[INSTRUMENTS];
  int instr_local[INSTRUMENTS];
  int instr_base[INSTRUMENTS];
  int instr_ref[INSTRUMENTS];
  int instr_phase[INSTRUMENTS];
  int instr_kind[INSTRUMENTS];
  int instr_front[INSTRUMENTS];
  int instr_back[INSTRUMENTS];

  function new();
    foreach (instr_front[i]) begin
      instr_front[i] = -1;
      instr_back[i]  = -1;
    end
  endfunction

  function void add_session(int session, int firm, bit priv_control, bit priv_firm, bit enabled = 1);
    sess_configured[session]   = 1;
    sess_enabled[session]      = enabled;
    sess_killed[session]       = 0;
    sess_firm[session]         = firm;
    sess_priv_control[session] = priv_control;
    sess_priv_firm[session]    = priv_firm;
    sess_interval[session]     = 0;
    sess_depth[session]        = 0;
    sess_tat[session]          = 0;
  endfunction

  // Interval and depth in 16 ns units, tat in ns
  function void set_throttle(int session, int interval, int depth, logic [63:0] tat = 0);
    sess_interval[session] = interval;
    sess_depth[session]    = depth;
    sess_tat[session]      = tat;
  endfunction

  function void add_instrument(int instrument, int lane, int local_index, int base, int reference, int phase);
    instr_configured[instrument] = 1;
    instr_lane[instrument]       = lane;
    instr_local[instrument]      = local_index;
    instr_base[instrument]       = base;
    instr_ref[instrument]        = reference;
    instr_phase[instrument]      = phase;
  endfunction

  // A spread entry in the table before the engine runs; the legs must be
  // configured outrights of the same lane
  function void add_spread(int spread, int front, int back, int local_index, int base, int phase);
    add_instrument(spread, instr_lane[front], local_index, base, base + 128, phase);
    instr_kind[spread]  = KIND_SPREAD;
    instr_front[spread] = front;
    instr_back[spread]  = back;
  endfunction

  // --------------------------------------------------------------------------
  // Spread relations of the table
  // --------------------------------------------------------------------------
  function table_entry_t entry(int instrument);
    table_entry_t value;
    value.configured  = instr_configured[instrument];
    value.lane        = instr_lane[instrument];
    value.local_index = instr_local[instrument];
    value.base        = instr_base[instrument];
    value.reference   = instr_ref[instrument];
    value.phase       = instr_phase[instrument];
    value.kind        = instr_kind[instrument];
    value.front       = instr_kind[instrument] == KIND_SPREAD ? instr_front[instrument] : -1;
    value.back        = instr_kind[instrument] == KIND_SPREAD ? instr_back[instrument] : -1;
    return value;
  endfunction

  function void set_entry(int instrument, table_entry_t value);
    instr_configured[instrument] = value.configured;
    instr_lane[instrument]       = value.lane;
    instr_local[instrument]      = value.local_index;
    instr_base[instrument]       = value.base;
    instr_ref[instrument]        = value.reference;
    instr_phase[instrument]      = value.phase;
    instr_kind[instrument]       = value.kind;
    instr_front[instrument]      = value.kind == KIND_SPREAD ? value.front : -1;
    instr_back[instrument]       = value.kind == KIND_SPREAD ? value.back : -1;
  endfunction

  function bit is_spread(int instrument);
    return instr_configured[instrument] && instr_kind[instrument] == KIND_SPREAD;
  endfunction

  // Spreads of which an outright is a leg, in ascending instrument order
  function void spreads_of(int outright, ref int spreads[$]);
    spreads.delete();
    for (int s = 0; s < INSTRUMENTS; s++)
      if (is_spread(s) && (instr_front[s] == outright || instr_back[s] == outright)) spreads.push_back(s);
  endfunction

  function bit holds_relation(int instrument);
    int spreads[$];
    if (is_spread(instrument)) return 1;
    spreads_of(instrument, spreads);
    return spreads.size() > 0;
  endfunction

  function int relation_slots_used(int lane);
    int used = 0;
    for (int i = 0; i < INSTRUMENTS; i++) if (instr_lane[i] == lane && holds_relation(i)) used++;
    return used;
  endfunction

  // Expected INSTR_STATUS of an INSTR_CMD write of value to instrument.
  // phase_now holds the phase of every instrument as the router holds it,
  // in-band changes included.
  function int table_status(int instrument, table_entry_t value, bit stopped, ref int phase_now[INSTRUMENTS]);
    table_entry_t current = entry(instrument);
    int front = value.front;
    int back = value.back;
    int spreads[$];

    if (!stopped) return TBL_RUNNING;

    // Entry that holds a relation now
    if (holds_relation(instrument)) begin
      if (is_spread(instrument) && (!value.configured || value.kind != KIND_SPREAD)) begin
        if (phase_now[instrument] == PHASE_OPEN || phase_now[current.front] == PHASE_OPEN ||
            phase_now[current.back] == PHASE_OPEN)
          return TBL_OPEN;
        return TBL_OK;
      end
      if (value.lane != current.lane || value.local_index != current.local_index || value.base != current.base ||
          value.kind != current.kind || value.configured != current.configured ||
          value.phase != phase_now[instrument])
        return TBL_LOCKED;
      if (is_spread(instrument) && (front != current.front || back != current.back)) return TBL_LOCKED;
      return TBL_OK;
    end

    // New spread
    if (value.configured && value.kind == KIND_SPREAD) begin
      int needed = 1;
      int legs[2] = '{front, back};
      if (front == back || front == instrument || back == instrument) return TBL_LEGS;
      foreach (legs[k]) begin
        if (legs[k] < 0 || legs[k] >= INSTRUMENTS) return TBL_LEGS;
        if (!instr_configured[legs[k]] || instr_kind[legs[k]] != KIND_OUTRIGHT || instr_lane[legs[k]] != value.lane)
          return TBL_LEGS;
      end
      if (value.phase == PHASE_OPEN || phase_now[front] == PHASE_OPEN || phase_now[back] == PHASE_OPEN)
        return TBL_OPEN;
      spreads_of(front, spreads);
      if (spreads.size() >= 2) return TBL_LEG_FULL;
      spreads_of(back, spreads);
      if (spreads.size() >= 2) return TBL_LEG_FULL;
      for (int s = 0; s < INSTRUMENTS; s++)
        if (is_spread(s) && ((instr_front[s] == front && instr_back[s] == back) ||
                             (instr_front[s] == back && instr_back[s] == front)))
          return TBL_SAME_LEGS;
      if (!holds_relation(front)) needed++;
      if (!holds_relation(back)) needed++;
      if (relation_slots_used(value.lane) + needed > RELATION_SLOTS) return TBL_SLOTS;
    end
    return TBL_OK;
  endfunction

  function longint ring_records();
    return longint'(128) << jrn_pages_log2;
  endfunction
endclass

// ----------------------------------------------------------------------------
// A message as queued by its port
// ----------------------------------------------------------------------------
typedef struct {
  msg_t   msg;
  int     port;
  int     verdict;
  logic [63:0] key_ts;
  key_t   key;
  int     firm;
  bit     priv_firm;
  longint accept_tod;
  longint accept_cycle;
  bit     in_window;
  bit     must_be_late;
  bit     released;
  bit     injected;
} queued_t;

// Session entry written through the table window, applied in replay
typedef struct {
  longint      cycle;
  int          session;
  bit          configured;
  bit          enabled;
  bit          killed;
  int          interval;
  int          depth;
  logic [63:0] tat;
} session_write_t;

typedef struct {
  longint cycle;
  int     session;
} apb_kill_t;

// ----------------------------------------------------------------------------
// Ingress and sequencer model
// ----------------------------------------------------------------------------
class hsm_tb_sequencer_model;
  hsm_tb_config config_;
  logic [63:0] watermark[PORTS];
  int ingress_latency_ns = 12;
  queued_t queued[$];
  int by_client[logic [47:0]];
  int by_record[int];
  int heartbeats;
  int heartbeats_dropped;
  int injected_below_frontier;
  int errors;
  hsm_tb_coverage coverage;

  // Watermark of each port after each of its beats, by handshake cycle
  longint mark_cycle[PORTS][$];
  logic [63:0] mark_value[PORTS][$];

  // Sessions that have had a THROTTLED verdict, and whether any port was
  // disabled at run time, which raises its watermark unseen
  bit throttled_seen[4096];
  bit ports_toggled;

  // Session state as the ports hold it
  bit configured[4096];
  bit enabled[4096];
  bit killed[4096];
  int interval[4096];
  int depth[4096];
  logic [63:0] tat[4096];

  // Table writes and KILL_SESSION writes since the last engine reset
  session_write_t session_writes[$];
  apb_kill_t apb_kills[$];
  int kill_inject_cycles = 16;

  function new(hsm_tb_config config_);
    this.config_ = config_;
    reset();
  endfunction

  // An engine reset leaves every session unconfigured until the table
  // writes are replayed, and the traffic shadow starts from the table itself
  function void reset(bit after_engine_reset = 0);
    foreach (watermark[p]) watermark[p] = 0;
    for (int s = 0; s < 4096; s++) begin
      configured[s] = after_engine_reset ? 0 : config_.sess_configured[s];
      enabled[s]    = after_engine_reset ? 0 : config_.sess_enabled[s];
      killed[s]     = after_engine_reset ? 0 : config_.sess_killed[s];
      interval[s]   = after_engine_reset ? 0 : config_.sess_interval[s];
      depth[s]      = after_engine_reset ? 0 : config_.sess_depth[s];
      tat[s]        = after_engine_reset ? 0 : config_.sess_tat[s];
      throttled_seen[s] = 0;
    end
    foreach (mark_cycle[p]) begin
      mark_cycle[p].delete();
      mark_value[p].delete();
    end
    queued.delete();
    by_client.delete();
    by_record.delete();
  endfunction

  function void clear_events();
    session_writes.delete();
    apb_kills.delete();
    ports_toggled = 0;
  endfunction

  function void note_session_write(int session, longint cycle);
    session_write_t write;
    write.cycle      = cycle;
    write.session    = session;
    write.configured = config_.sess_configured[session];
    write.enabled    = config_.sess_enabled[session];
    write.killed     = config_.sess_killed[session];
    write.interval   = config_.sess_interval[session];
    write.depth      = config_.sess_depth[session];
    write.tat        = config_.sess_tat[session];
    session_writes.push_back(write);
  endfunction

  function void note_apb_kill(int session, longint cycle);
    apb_kill_t kill;
    kill.cycle   = cycle;
    kill.session = session;
    apb_kills.push_back(kill);
  endfunction

  function void apply_write(session_write_t write);
    configured[write.session] = write.configured;
    enabled[write.session]    = write.enabled;
    killed[write.session]     = write.killed;
    interval[write.session]   = write.interval;
    depth[write.session]      = write.depth;
    tat[write.session]        = write.tat;
  endfunction

  function int check_fields(msg_t msg, int port);
    case (int'(msg.kind))
      MSG_ADD: begin
        if (msg.quantity == 0 || msg.display > msg.quantity || msg.tif == TIF_INVALID ||
            (msg.market && msg.post_only) || (msg.tif != TIF_REST && msg.display != 0))
          return R_BAD_FIELD;
      end
      MSG_CANCEL, MSG_REPLACE: if (msg.order_id[31:26] != 0) return R_BAD_FIELD;
      MSG_MASS_CANCEL: begin
        if (!msg.scope && int'(msg.order_id[11:0]) != int'(msg.session)) return R_BAD_FIELD;
        if (msg.scope && int'(msg.order_id[11:0]) != config_.sess_firm[msg.session]) return R_BAD_FIELD;
      end
      MSG_CONTROL: begin
        if (msg.action == ACTION_INVALID) return R_BAD_FIELD;
        if (msg.action == ACTION_REFERENCE && msg.scope) return R_BAD_FIELD;
        if (msg.action == ACTION_KILL && int'(msg.order_id[11:8]) != port) return R_BAD_FIELD;
      end
      default: ;
    endcase
    return R_ACCEPTED;
  endfunction

  // Token bucket kept as the time at which it is full again, in 70-bit
  // signed arithmetic so that no difference of two 64-bit times wraps
  function bit take_token(int session, logic [63:0] timestamp);
    logic signed [69:0] now, full_at, spacing, limit, backlog;
    now     = $signed({6'd0, timestamp});
    full_at = $signed({6'd0, tat[session]});
    spacing = 70'(16) * 70'(interval[session]);
    limit   = 70'(16) * 70'(depth[session]);
    backlog = full_at > now ? full_at - now : 70'sd0;
    if (backlog + spacing > limit) return 0;
    tat[session] = 64'((full_at > now ? full_at : now) + spacing);
    return 1;
  endfunction

  // Verdict of one message in its port's order; heartbeats return 0
  function bit ingress(accepted_t entry);
    msg_t msg = entry.msg;
    int port = entry.port;
    int session = int'(msg.session);
    bit ts_valid;
    queued_t item;
    int verdict = R_ACCEPTED;

    ts_valid = msg.timestamp >= watermark[port] &&
               msg.timestamp <= 64'(entry.tod) + 64'(AHEAD_LIMIT);

    if (msg.kind == MSG_HEARTBEAT) begin
      heartbeats++;
      if (ts_valid) watermark[port] = msg.timestamp;
      else heartbeats_dropped++;
      mark_cycle[port].push_back(entry.cycle);
      mark_value[port].push_back(watermark[port]);
      return 0;
    end

    if (msg.kind < MSG_ADD || msg.kind > MSG_CONTROL) verdict = R_UNKNOWN_TYPE;
    else if (int'(msg.session[11:8]) != port) verdict = R_WRONG_PORT;
    else if (!configured[session]) verdict = R_SESSION_UNCONFIGURED;
    else if (killed[session]) verdict = R_SESSION_KILLED;
    else if (!enabled[session]) verdict = R_SESSION_DISABLED;
    else if (msg.timestamp < watermark[port]) verdict = R_TS_BEHIND;
    else if (msg.timestamp > 64'(entry.tod) + 64'(AHEAD_LIMIT)) verdict = R_TS_AHEAD;
    else if (check_fields(msg, port) != R_ACCEPTED) verdict = R_BAD_FIELD;
    else if ((msg.kind == MSG_CONTROL && !config_.sess_priv_control[session]) ||
             (msg.kind == MSG_MASS_CANCEL && msg.scope && !config_.sess_priv_firm[session]))
      verdict = R_NO_PRIVILEGE;
    else if ((msg.kind == MSG_ADD || msg.kind == MSG_REPLACE) && int'(msg.quantity) > config_.max_quantity)
      verdict = R_QTY_LIMIT;
    else if (interval[session] != 0 && !take_token(session, msg.timestamp)) verdict = R_THROTTLED;

    // A kill marks its target in port order
    if (verdict == R_ACCEPTED && msg.kind == MSG_CONTROL && msg.action == ACTION_KILL) begin
      if (coverage != null) coverage.sample_kill(0, throttled_seen[msg.order_id[11:0]]);
      killed[msg.order_id[11:0]] = 1;
    end
    if (verdict == R_THROTTLED) begin
      throttled_seen[session] = 1;
      if (coverage != null)
        coverage.sample_throttle(msg.kind == MSG_CONTROL && msg.action == ACTION_KILL ? THROTTLED_KILL : int'(msg.kind));
    end

    item.msg        = msg;
    item.port       = port;
    item.verdict    = verdict;
    item.key_ts     = ts_valid ? msg.timestamp : watermark[port];
    watermark[port] = item.key_ts;
    mark_cycle[port].push_back(entry.cycle);
    mark_value[port].push_back(watermark[port]);
    item.key        = make_key(item.key_ts, port);
    item.firm       = configured[session] && int'(msg.session[11:8]) == port ? config_.sess_firm[session] : 0;
    item.priv_firm  = configured[session] && config_.sess_priv_firm[session];
    item.accept_tod = entry.tod;
    item.accept_cycle = entry.cycle;
    item.in_window  = ts_valid && entry.tod + ingress_latency_ns <= longint'(msg.timestamp) + config_.hold_window;
    item.released   = 0;
    item.injected   = 0;
    if (by_client.exists(msg.client_id)) $fatal(1, "stimulus reuses client ID %0h", msg.client_id);
    by_client[msg.client_id] = queued.size();
    queued.push_back(item);
    return 1;
  endfunction

  // A KILL_SESSION kill as its port queues it: no check, the watermark as
  // its timestamp, never late
  function void inject_kill(int port, int target, longint cycle, int record);
    queued_t item;
    msg_t msg = '0;
    msg.kind      = 4'(MSG_CONTROL);
    msg.session   = 12'(target);
    msg.action    = 2'(ACTION_KILL);
    msg.order_id  = 32'(target);
    msg.injected  = 1'b1;
    msg.timestamp = watermark[port];
    if (coverage != null) coverage.sample_kill(1, throttled_seen[target]);
    killed[target] = 1;
    item = '{default: 0};
    item.msg          = msg;
    item.port         = port;
    item.verdict      = R_ACCEPTED;
    item.key_ts       = watermark[port];
    item.key          = make_key(watermark[port], port);
    item.firm         = configured[target] ? config_.sess_firm[target] : 0;
    item.priv_firm    = configured[target] && config_.sess_priv_firm[target];
    item.accept_tod   = 0;
    item.accept_cycle = cycle;
    item.in_window    = 1;
    item.injected     = 1;
    by_record[record] = queued.size();
    queued.push_back(item);
  endfunction

  function void place_kill(int port, apb_kill_t kill, msg_t record, int index, longint next_cycle,
                            longint previous_cycle);
    if (int'(record.session) != kill.session) begin
      $error("sequencer: port %0d injected a kill of session %0h, expected %0h", port, record.session, kill.session);
      errors++;
    end
    if (next_cycle >= 0 && next_cycle < kill.cycle - 2) begin
      $error("sequencer: injected kill of session %0h placed before a beat accepted at cycle %0d, written at cycle %0d",
             kill.session, next_cycle, kill.cycle);
      errors++;
    end
    if (previous_cycle > kill.cycle + kill_inject_cycles) begin
      $error("sequencer: injected kill of session %0h placed after a beat accepted at cycle %0d, written at cycle %0d",
             kill.session, previous_cycle, kill.cycle);
      errors++;
    end
    inject_kill(port, kill.session, kill.cycle, index);
  endfunction

  // Replay one port's handshakes with the table writes and KILL_SESSION
  // kills in between. The journal keeps each port's own order, so the
  // records of the port before an injected kill give its place among the
  // queued beats. Among heartbeats it goes where the watermark equals its
  // timestamp. The place must lie within kill_inject_cycles of the write.
  function void replay_port(int port, accepted_t log[$], logic [255:0] records[$]);
    bit mine[logic [47:0]];
    int inject_record[$];
    int inject_after[$];
    apb_kill_t kills[$];
    int next_write = 0;
    int next_kill = 0;
    int queued_beats = 0;
    int count = 0;

    foreach (log[i]) mine[log[i].msg.client_id] = 1;
    foreach (records[n]) begin
      msg_t record = records[n];
      if (record.injected && int'(record.session[11:8]) == port) begin
        inject_record.push_back(n);
        inject_after.push_back(count);
      end else if (mine.exists(record.client_id)) begin
        count++;
      end
    end
    foreach (apb_kills[k]) if (apb_kills[k].session / 256 == port) kills.push_back(apb_kills[k]);
    if (kills.size() != inject_record.size()) begin
      $error("sequencer: port %0d took %0d KILL_SESSION writes but journaled %0d injected kills", port,
             kills.size(), inject_record.size());
      errors++;
    end

    for (int i = 0; i <= log.size(); i++) begin
      // Table writes and injected kills that belong before this handshake,
      // in the order of their APB writes
      forever begin
        bit write_due = next_write < session_writes.size() &&
                        (i == log.size() || session_writes[next_write].cycle < log[i].cycle);
        bit kill_due = 0;
        if (next_kill < inject_record.size() && next_kill < kills.size() && inject_after[next_kill] == queued_beats) begin
          msg_t record = records[inject_record[next_kill]];
          bit last_place = i == log.size() || log[i].msg.kind != MSG_HEARTBEAT;
          bit after_write = i == log.size() || log[i].cycle >= kills[next_kill].cycle - 2;
          kill_due = last_place || (after_write && record.timestamp == watermark[port]);
        end
        if (write_due && (!kill_due || session_writes[next_write].cycle < kills[next_kill].cycle)) begin
          if (session_writes[next_write].session / 256 == port) apply_write(session_writes[next_write]);
          next_write++;
        end else if (kill_due) begin
          place_kill(port, kills[next_kill], records[inject_record[next_kill]], inject_record[next_kill],
                     i < log.size() ? log[i].cycle : -1, i > 0 ? log[i-1].cycle : -1);
          next_kill++;
        end else begin
          break;
        end
      end

      if (i < log.size() && ingress(log[i])) queued_beats++;
    end
  endfunction

  // A message that entered after a younger message had already reported
  // must be late. release_cycles holds the first report cycle of each record.
  function void mark_late_candidates(int order[$], longint release_cycles[$]);
    key_t running[$];
    foreach (queued[m]) queued[m].must_be_late = 0;
    foreach (order[n]) running.push_back(n == 0 || queued[order[n]].key > running[n-1] ? queued[order[n]].key : running[n-1]);
    foreach (queued[m]) begin
      int low = 0;
      int high = order.size();
      if (queued[m].in_window || !queued[m].released) continue;
      while (low < high) begin
        int middle = (low + high) / 2;
        if (middle < release_cycles.size() && release_cycles[middle] < queued[m].accept_cycle) low = middle + 1;
        else high = middle;
      end
      if (low > 0 && running[low-1] > queued[m].key) queued[m].must_be_late = 1;
    end
  endfunction

  // A released message W went out by the time rule alone when another
  // enabled port's watermark was below W's timestamp at the release: that
  // port's queue then held nothing older than W, and its horizon was below
  // W. The release lies before W's first report, and the watermark only
  // rises, so the watermark over the beats handed over before that report
  // bounds it from above. Ports that have handed over nothing since reset
  // are left out, and so are runs in which a port was disabled.
  function void cover_releases(int order[$], longint release_cycles[$]);
    if (coverage == null || ports_toggled) return;
    foreach (order[n]) begin
      queued_t item = queued[order[n]];
      longint lag = 0;
      if (release_cycles[n] == 64'h7FFF_FFFF_FFFF_FFFF) continue;
      for (int p = 0; p < PORTS; p++) begin
        int low = 0;
        int high = mark_cycle[p].size();
        if (p == item.port || !config_.port_enable_mask[p]) continue;
        while (low < high) begin
          int middle = (low + high) / 2;
          if (mark_cycle[p][middle] < release_cycles[n]) low = middle + 1;
          else high = middle;
        end
        if (low > 0 && mark_value[p][low-1] < item.key_ts && longint'(item.key_ts - mark_value[p][low-1]) > lag)
          lag = longint'(item.key_ts - mark_value[p][low-1]);
      end
      if (lag > 0) coverage.sample_release(lag > config_.hold_window ? LAG_STOPPED : LAG_SKEW);
    end
  endfunction

  function void check_late(int order[$], bit late[$]);
    foreach (order[n])
      if (!late[n] && queued[order[n]].must_be_late) begin
        $error("sequencer: client %0h entered after a younger message reported but is not late",
               queued[order[n]].msg.client_id);
        errors++;
      end
  endfunction

  // Check the released stream and give back the queue index of each record
  function void check_release(logic [255:0] records[$], ref int order[$], ref bit late[$],
                              input bit report_missing = 1);
    key_t frontier = '0;
    bit   any = 0;
    int   late_count = 0;
    order.delete();
    late.delete();
    injected_below_frontier = 0;
    foreach (queued[i]) queued[i].released = 0;
    foreach (records[n]) begin
      msg_t record = records[n];
      msg_t expected;
      int index;
      bit is_late;
      if (record.injected && by_record.exists(n)) begin
        index = by_record[n];
      end else if (!by_client.exists(record.client_id)) begin
        $error("sequencer: record %0d (client %0h) matches no message sent", n, record.client_id);
        errors++;
        continue;
      end else begin
        index = by_client[record.client_id];
      end
      if (queued[index].released) begin
        $error("sequencer: record %0d repeats client %0h", n, record.client_id);
        errors++;
        continue;
      end
      queued[index].released = 1;
      is_late = any && queued[index].key < frontier && !queued[index].injected;
      if (any && queued[index].key < frontier && queued[index].injected) injected_below_frontier++;
      if (!any || queued[index].key > frontier) frontier = queued[index].key;
      any = 1;
      late_count += is_late;
      expected = queued[index].msg;
      expected.verdict = 5'(queued[index].verdict);
      expected.late = is_late;
      if (record !== expected) begin
        $error("journal: record %0d client %0h differs: got verdict %0d late %0b, expected verdict %0d late %0b%s",
               n, record.client_id, record.verdict, record.late, expected.verdict, expected.late,
               ({record.verdict, record.late} == {expected.verdict, expected.late}) ? " (other fields)" : "");
        errors++;
      end
      if (is_late && queued[index].in_window) begin
        $error("sequencer: client %0h entered inside the window but released after a younger key", record.client_id);
        errors++;
      end
      order.push_back(index);
      late.push_back(is_late);
    end
    if (report_missing)
      foreach (queued[i]) if (!queued[i].released) begin
        $error("sequencer: client %0h from port %0d never released", queued[i].msg.client_id, queued[i].port);
        errors++;
      end
  endfunction
endclass
