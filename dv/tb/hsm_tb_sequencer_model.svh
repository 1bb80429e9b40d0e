// ============================================================================
// hsm_tb_sequencer_model.svh : ingress checks, ordering keys and release check
// ============================================================================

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

  // Instrument table
  bit instr_configured[INSTRUMENTS];
  int instr_lane[INSTRUMENTS];
  int instr_local[INSTRUMENTS];
  int instr_base[INSTRUMENTS];
  int instr_ref[INSTRUMENTS];
  int instr_phase[INSTRUMENTS];

  function void add_session(int session, int firm, bit priv_control, bit priv_firm, bit enabled = 1);
    sess_configured[session]   = 1;
    sess_enabled[session]      = enabled;
    sess_killed[session]       = 0;
    sess_firm[session]         = firm;
    sess_priv_control[session] = priv_control;
    sess_priv_firm[session]    = priv_firm;
  endfunction

  function void add_instrument(int instrument, int lane, int local_index, int base, int reference, int phase);
    instr_configured[instrument] = 1;
    instr_lane[instrument]       = lane;
    instr_local[instrument]      = local_index;
    instr_base[instrument]       = base;
    instr_ref[instrument]        = reference;
    instr_phase[instrument]      = phase;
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
} queued_t;

// ----------------------------------------------------------------------------
// Ingress and sequencer model
// ----------------------------------------------------------------------------
class hsm_tb_sequencer_model;
  hsm_tb_config config_;
  logic [63:0] watermark[PORTS];
  bit killed[4096];
  int ingress_latency_ns = 12;
  queued_t queued[$];
  int by_client[logic [47:0]];
  int heartbeats;
  int heartbeats_dropped;
  int errors;

  function new(hsm_tb_config config_);
    this.config_ = config_;
    reset();
  endfunction

  function void reset();
    foreach (watermark[p]) watermark[p] = 0;
    foreach (killed[s]) killed[s] = config_.sess_killed[s];
    queued.delete();
    by_client.delete();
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
      return 0;
    end

    if (msg.kind < MSG_ADD || msg.kind > MSG_CONTROL) verdict = R_UNKNOWN_TYPE;
    else if (int'(msg.session[11:8]) != port) verdict = R_WRONG_PORT;
    else if (!config_.sess_configured[session]) verdict = R_SESSION_UNCONFIGURED;
    else if (killed[session]) verdict = R_SESSION_KILLED;
    else if (!config_.sess_enabled[session]) verdict = R_SESSION_DISABLED;
    else if (msg.timestamp < watermark[port]) verdict = R_TS_BEHIND;
    else if (msg.timestamp > 64'(entry.tod) + 64'(AHEAD_LIMIT)) verdict = R_TS_AHEAD;
    else if (check_fields(msg, port) != R_ACCEPTED) verdict = R_BAD_FIELD;
    else if ((msg.kind == MSG_CONTROL && !config_.sess_priv_control[session]) ||
             (msg.kind == MSG_MASS_CANCEL && msg.scope && !config_.sess_priv_firm[session]))
      verdict = R_NO_PRIVILEGE;
    else if ((msg.kind == MSG_ADD || msg.kind == MSG_REPLACE) && int'(msg.quantity) > config_.max_quantity)
      verdict = R_QTY_LIMIT;

    // A kill marks its target in port order
    if (verdict == R_ACCEPTED && msg.kind == MSG_CONTROL && msg.action == ACTION_KILL)
      killed[msg.order_id[11:0]] = 1;

    item.msg        = msg;
    item.port       = port;
    item.verdict    = verdict;
    item.key_ts     = ts_valid ? msg.timestamp : watermark[port];
    watermark[port] = item.key_ts;
    item.key        = make_key(item.key_ts, port);
    item.firm       = config_.sess_configured[session] && int'(msg.session[11:8]) == port ?
                      config_.sess_firm[session] : 0;
    item.priv_firm  = config_.sess_configured[session] && config_.sess_priv_firm[session];
    item.accept_tod = entry.tod;
    item.accept_cycle = entry.cycle;
    item.in_window  = ts_valid && entry.tod + ingress_latency_ns <= longint'(msg.timestamp) + config_.hold_window;
    item.released   = 0;
    if (by_client.exists(msg.client_id)) $fatal(1, "stimulus reuses client ID %0h", msg.client_id);
    by_client[msg.client_id] = queued.size();
    queued.push_back(item);
    return 1;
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
    foreach (queued[i]) queued[i].released = 0;
    foreach (records[n]) begin
      msg_t record = records[n];
      msg_t expected;
      int index;
      bit is_late;
      if (!by_client.exists(record.client_id)) begin
        $error("sequencer: record %0d (client %0h) matches no message sent", n, record.client_id);
        errors++;
        continue;
      end
      index = by_client[record.client_id];
      if (queued[index].released) begin
        $error("sequencer: record %0d repeats client %0h", n, record.client_id);
        errors++;
        continue;
      end
      queued[index].released = 1;
      is_late = any && queued[index].key < frontier;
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
