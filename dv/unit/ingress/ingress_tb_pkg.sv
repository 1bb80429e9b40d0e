// ============================================================================
// ingress_tb_pkg.sv : ingress reference model, stimulus and environment
// ============================================================================

package ingress_tb_pkg;

  import hsm_pkg::*;

  localparam int TABLE_ADDR_W = 8;
  localparam int TABLE_DATA_W = 131;
  localparam logic [64:0] FUTURE = 65'd1 << 30;

  // Latency and limits of the ingress unit
  localparam int LATENCY = 6;
  localparam int HEARTBEAT_LATENCY = 4;
  localparam int CSR_WRITE_ACK_MAX = 5;
  localparam int CSR_READ_ACK_MAX = 7;
  localparam int KILL_ACK_MAX = 3;
  localparam int READ_LAG = 3;

  // ==========================================================================
  // Reference model
  // ==========================================================================

  // Checks run in order and the first failing one names the reason. The
  // ordering timestamp falls back to the watermark when the message's own
  // timestamp is invalid.
  class ingress_model;

    int unsigned            port;
    bit              [63:0] watermark;
    session_flags_t         flags            [256];
    session_entry_t         entries          [256];
    bit                     entry_known      [256];
    port_entry_t            expected         [  $];
    longint unsigned        entry_reads;
    longint unsigned        messages;
    longint unsigned        heartbeats;
    longint unsigned        heartbeats_valid;
    longint unsigned        raises;
    longint unsigned        reasons          [ 32];

    // Throttle and kill counts
    longint unsigned        tokens_taken;
    longint unsigned        bucket_full;
    longint unsigned        bucket_jump;
    longint unsigned        bucket_last_token;
    longint unsigned        bucket_short;
    longint unsigned        bucket_never;
    longint unsigned        kills_set;
    longint unsigned        kills_idle;
    longint unsigned        kills_refused        [ 32];
    longint unsigned        injected;
    longint unsigned        killed_behind;
    int unsigned            queued_by_session    [256];

    // Standby record counts
    longint unsigned        replays;
    longint unsigned        replay_tokens;
    longint unsigned        replay_kills;
    longint unsigned        replay_reads;
    longint unsigned        replay_over;

    function new(int unsigned port_number);
      port = port_number;
      foreach (entry_known[i]) entry_known[i] = 1'b0;
      reset();
    endfunction

    function void reset();
      watermark = '0;
      foreach (flags[i]) flags[i] = '0;
      foreach (queued_by_session[i]) queued_by_session[i] = 0;
      expected.delete();
    endfunction

    // Token bucket of one session, kept as the time at which it is full
    // again. Every quantity is a signed value wide enough to hold any sum.
    function bit bucket_take(int index, bit [63:0] timestamp);
      logic signed [71:0] tat;
      logic signed [71:0] now;
      logic signed [71:0] spacing;
      logic signed [71:0] depth;
      logic signed [71:0] debt;
      tat = 72'(entries[index].tat);
      now = 72'(timestamp);
      spacing = 72'(entries[index].interval) * 72'sd16;
      depth = 72'(entries[index].depth) * 72'sd16;
      debt = tat - now;
      if (debt < 0) debt = 0;
      if (spacing > depth) bucket_never++;
      if (debt + spacing <= depth) begin
        tokens_taken++;
        if (debt == 0) bucket_full++;
        if (now - tat > depth) bucket_jump++;
        if (debt + spacing == depth && debt != 0) bucket_last_token++;
        entries[index].tat = 64'(((tat > now) ? tat : now) + spacing);
        return 1'b1;
      end
      if (debt + spacing == depth + 1) bucket_short++;
      return 1'b0;
    endfunction

    // KILL_SESSION, injected in port order at the watermark
    function void inject(bit [11:0] session);
      port_entry_t entry;
      entry = '0;
      entry.msg.msg_type = MSG_CONTROL;
      entry.msg.session = session;
      entry.msg.action = CTL_KILL_SESSION;
      entry.msg.order_id = 32'(session);
      entry.msg.injected = 1'b1;
      entry.msg.timestamp = watermark;
      entry.key_ts = watermark;
      entry.injected = 1'b1;
      expected.push_back(entry);
      flags[session[7:0]].killed = 1'b1;
      injected++;
    endfunction

    // Copy of the session state and counters, with nothing expected
    function ingress_model clone();
      ingress_model copy;
      copy = new(port);
      copy.watermark = watermark;
      copy.flags = flags;
      copy.entries = entries;
      copy.entry_known = entry_known;
      copy.entry_reads = entry_reads;
      copy.tokens_taken = tokens_taken;
      copy.reasons = reasons;
      return copy;
    endfunction

    // A standby record of this port as the standby applies it: the key
    // raises the watermark, a token taken on the primary moves the bucket
    // from the message's own timestamp, and an accepted kill marks its
    // target. Only a record that may have taken a token reads the entry.
    function void replay(port_entry_t r);
      int        local_index;
      int        target;
      bit [71:0] tat;
      bit [71:0] now;
      replays++;
      if (r.key_ts > watermark) watermark = r.key_ts;
      local_index = r.msg.session[7:0];
      if (r.msg.verdict == RSN_NONE && !r.injected && r.msg.session[11:8] == port
          && flags[local_index].configured && r.msg.msg_type != MSG_HEARTBEAT) begin
        replay_reads++;
        entry_reads++;
        if (entries[local_index].interval != 0) begin
          tat = 72'(entries[local_index].tat);
          now = 72'(r.msg.timestamp);
          if (((tat > now) ? tat - now : 72'd0) + 72'(entries[local_index].interval) * 72'd16
              > 72'(entries[local_index].depth) * 72'd16) begin
            replay_over++;
          end
          entries[local_index].tat =
              64'(((tat > now) ? tat : now) + 72'(entries[local_index].interval) * 72'd16);
          replay_tokens++;
          tokens_taken++;
        end
      end
      target = r.msg.order_id[7:0];
      if (r.msg.verdict == RSN_NONE && r.msg.order_id[11:8] == port
          && (r.injected || (r.msg.msg_type == MSG_CONTROL && r.msg.action == CTL_KILL_SESSION)))
          begin
        flags[target].killed = 1'b1;
        replay_kills++;
      end
    endfunction

    function void table_write(int addr, bit [TABLE_DATA_W-1:0] data);
      flags[addr] = session_flags_t'(data[130:128]);
      entries[addr] = session_entry_t'(data[127:0]);
      entry_known[addr] = 1'b1;
    endfunction

    function bit timestamp_ok(bit [63:0] ts, bit [63:0] tod);
      bit [64:0] limit;
      limit = {1'b0, tod} + FUTURE;
      return (ts >= watermark) && ({1'b0, ts} <= limit);
    endfunction

    function void raise(bit [63:0] frontier);
      raises++;
      if (frontier > watermark) watermark = frontier;
    endfunction

    function bit field_bad(msg_t m, session_entry_t e);
      bit [11:0] target;
      target = m.order_id[11:0];
      case (m.msg_type)
        4'd1: begin
          if (m.quantity == 0) return 1;
          if (m.display > m.quantity) return 1;
          if (m.tif == 3) return 1;
          if (m.market && m.post_only) return 1;
          if ((m.tif == 1 || m.tif == 2) && m.display != 0) return 1;
        end
        4'd2, 4'd3: begin
          if (m.order_id[31:26] != 0) return 1;
        end
        4'd6: begin
          if (m.action == 3) return 1;
          if (m.action == 1 && m.scope) return 1;
          if (m.action == 2 && target[11:8] != port) return 1;
        end
        4'd4: begin
          if (m.scope == 0 && target != m.session) return 1;
          if (m.scope == 1 && target != e.firm) return 1;
        end
        default: ;
      endcase
      return 0;
    endfunction

    function bit privilege_missing(msg_t m, session_entry_t e);
      if (m.msg_type == 4'd6 && !e.priv_control) return 1;
      if (m.msg_type == 4'd4 && m.scope == 1 && !e.priv_firm) return 1;
      return 0;
    endfunction

    // One beat in acceptance order, with tod and max_quantity as sampled
    // in its accept cycle
    function void take(msg_t m, bit [63:0] tod, bit [15:0] max_quantity);
      bit                   ts_ok;
      bit                   own;
      bit                   has_entry;
      session_flags_t       f;
      session_entry_t       e;
      bit             [4:0] reason;
      port_entry_t          entry;
      int                   local_index;

      ts_ok = timestamp_ok(m.timestamp, tod);

      if (m.msg_type == 4'd5) begin
        heartbeats++;
        if (ts_ok) begin
          heartbeats_valid++;
          watermark = m.timestamp;
        end
        return;
      end

      messages++;
      own = m.session[11:8] == port;
      local_index = m.session[7:0];
      f = flags[local_index];
      has_entry = own && f.configured;
      e = '0;
      if (has_entry) begin
        entry_reads++;
        if (!entry_known[local_index])
          $error("model: configured session %0d without entry", local_index);
        e = entries[local_index];
      end

      if (!(m.msg_type inside {4'd1, 4'd2, 4'd3, 4'd4, 4'd6})) reason = RSN_UNKNOWN_TYPE;
      else if (!own) reason = RSN_WRONG_PORT;
      else if (!f.configured) reason = RSN_SESSION_UNCONFIGURED;
      else if (f.killed) reason = RSN_SESSION_KILLED;
      else if (!f.enabled) reason = RSN_SESSION_DISABLED;
      else if (m.timestamp < watermark) reason = RSN_TS_BEHIND;
      else if ({1'b0, m.timestamp} > {1'b0, tod} + FUTURE) reason = RSN_TS_AHEAD;
      else if (field_bad(m, e)) reason = RSN_BAD_FIELD;
      else if (privilege_missing(m, e)) reason = RSN_NO_PRIVILEGE;
      else if ((m.msg_type == 4'd1 || m.msg_type == 4'd3) && m.quantity > max_quantity)
        reason = RSN_QTY_LIMIT;
      else if (e.interval != 0 && !bucket_take(local_index, m.timestamp)) reason = RSN_THROTTLED;
      else reason = RSN_NONE;

      reasons[reason]++;
      if (own && reason == RSN_SESSION_KILLED && queued_by_session[local_index] != 0) begin
        killed_behind++;
      end

      // An accepted kill marks its target in port order
      if (m.msg_type == 4'd6 && m.action == CTL_KILL_SESSION) begin
        if (reason == RSN_NONE) begin
          kills_set++;
          if (queued_by_session[m.order_id[7:0]] == 0) kills_idle++;
          flags[m.order_id[7:0]].killed = 1'b1;
        end else begin
          kills_refused[reason]++;
        end
      end

      entry = '0;
      entry.key_ts = ts_ok ? m.timestamp : watermark;
      entry.injected = 1'b0;
      entry.firm = e.firm;
      entry.priv_firm = e.priv_firm;
      entry.msg = m;
      entry.msg.verdict = reason;
      entry.msg.late = 1'b0;
      entry.msg.injected = 1'b0;
      expected.push_back(entry);
      if (own) queued_by_session[local_index]++;

      if (ts_ok) watermark = m.timestamp;
    endfunction

  endclass

  // ==========================================================================
  // Test settings
  // ==========================================================================

  class ingress_settings;
    int cycles = 20000;
    int gap_pct = 20;
    int pop_pct = 60;
    int stall_pct = 2;
    int heartbeat_pct = 15;
    int unknown_pct = 5;
    int error_pct = 10;
    int other_port_pct = 6;
    int stray_session_pct = 8;
    int csr_pct = 3;
    int resets = 0;
    int toggle_pct = 0;
    int quantity_change_pct = 0;
    bit burst = 0;
    bit heartbeats_only = 0;
    bit require_reasons = 0;
    bit require_latency = 0;
    bit require_full = 0;
    int tod_region = 0;
    int pool_size = 16;
    int throttle_pct = 50;
    int kill_pct = 0;
    int apb_kill_pct = 0;
    bit kill_after_reset = 0;
    bit settle = 0;
    bit require_throttle = 0;
    bit require_kills = 0;
    bit require_throttled = 0;
    int replay_records = 0;
    int replay_gap_pct = 40;
    int foreign_pct = 30;
    int replay_inject_permille = 0;
    bit failover_raise = 0;
    bit standby_writes = 0;
    bit require_replay = 0;
    int replay_resets = 0;

    function void read_plusargs();
      burst = $test$plusargs("burst");
      heartbeats_only = $test$plusargs("heartbeats_only");
      require_reasons = $test$plusargs("require_reasons");
      require_latency = $test$plusargs("require_latency");
      require_full = $test$plusargs("require_full");
      kill_after_reset = $test$plusargs("kill_after_reset");
      settle = $test$plusargs("settle");
      require_throttle = $test$plusargs("require_edges");
      require_kills = $test$plusargs("require_kills");
      require_throttled = $test$plusargs("require_throttled");
      failover_raise = $test$plusargs("failover_raise");
      standby_writes = $test$plusargs("standby_writes");
      require_replay = $test$plusargs("require_replay");
      if (burst) begin
        gap_pct   = 0;
        pop_pct   = 100;
        stall_pct = 0;
        csr_pct   = 0;
      end
      void'($value$plusargs("cycles=%d", cycles));
      void'($value$plusargs("gap=%d", gap_pct));
      void'($value$plusargs("pop=%d", pop_pct));
      void'($value$plusargs("stall=%d", stall_pct));
      void'($value$plusargs("heartbeat=%d", heartbeat_pct));
      void'($value$plusargs("unknown=%d", unknown_pct));
      void'($value$plusargs("error=%d", error_pct));
      void'($value$plusargs("csr=%d", csr_pct));
      void'($value$plusargs("resets=%d", resets));
      void'($value$plusargs("toggle=%d", toggle_pct));
      void'($value$plusargs("quantity_change=%d", quantity_change_pct));
      void'($value$plusargs("tod_region=%d", tod_region));
      void'($value$plusargs("pool=%d", pool_size));
      void'($value$plusargs("throttle=%d", throttle_pct));
      void'($value$plusargs("kill=%d", kill_pct));
      void'($value$plusargs("apb_kill=%d", apb_kill_pct));
      void'($value$plusargs("replay=%d", replay_records));
      void'($value$plusargs("replay_gap=%d", replay_gap_pct));
      void'($value$plusargs("foreign=%d", foreign_pct));
      void'($value$plusargs("replay_inject=%d", replay_inject_permille));
      void'($value$plusargs("replay_resets=%d", replay_resets));
    endfunction
  endclass

  // ==========================================================================
  // Message stimulus
  // ==========================================================================

  class ingress_stimulus;

    ingress_settings        settings;
    int unsigned            port;
    int                     pool       [16];
    bit              [63:0] gateway_ts;
    bit                     limit_used;

    function new(ingress_settings test_settings, int unsigned port_number);
      settings = test_settings;
      port = port_number;
      foreach (pool[i]) pool[i] = $urandom_range(255);
    endfunction

    function bit chance(int pct);
      return $urandom_range(99) < pct;
    endfunction

    function int pool_index();
      return pool[$urandom_range(settings.pool_size - 1)];
    endfunction

    // Buckets of 1 to 8 tokens, 16 ns to 1 us apart, now and then one that
    // never holds a token, with the state near the time of day, far ahead,
    // far behind or at the top of the range
    function bit [TABLE_DATA_W-1:0] random_table_word(bit [63:0] tod);
      session_flags_t f;
      session_entry_t e;
      int             r;
      f.configured = chance(88);
      f.enabled = chance(88);
      f.killed = chance(8);
      e = {$urandom, $urandom, $urandom, $urandom};
      e.firm = 12'($urandom_range(3));
      e.priv_control = chance(75);
      e.priv_firm = chance(60);
      if (!chance(settings.throttle_pct)) begin
        e.interval = '0;
      end else begin
        e.interval = INTERVAL_W'(chance(80) ? $urandom_range(64, 1) : $urandom_range((1 << 20) - 1, 1));
        r = $urandom_range(99);
        if (r < 80) e.depth = DEPTH_W'(e.interval * $urandom_range(8, 1));
        else if (r < 90) e.depth = DEPTH_W'(e.interval) - DEPTH_W'($urandom_range(1));
        else e.depth = DEPTH_W'($urandom);
      end
      r = $urandom_range(99);
      if (r < 60) e.tat = tod + 64'($urandom_range(4000)) - 64'd2000;
      else if (r < 70) e.tat = '0;
      else if (r < 80) e.tat = tod + 64'($urandom_range(1 << 30));
      else if (r < 85) e.tat = 64'hffff_ffff_ffff_ffff - 64'($urandom_range(64));
      return {f, e};
    endfunction

    function bit [63:0] next_timestamp(bit [63:0] tod, bit [63:0] hint_watermark);
      int        r;
      bit [63:0] margin;

      // A beat may wait on the bus while the time of day moves on, so only
      // at line rate without table traffic is the time of day at acceptance
      // the one seen here.
      margin = (settings.burst && settings.csr_pct == 0) ? 64'd0 : 64'd1 << 24;
      r = $urandom_range(999);
      if (gateway_ts + 64'd2000 < tod) gateway_ts = tod - 64'd2000;
      if (r < 50) begin
        return (hint_watermark > 64'd6000) ? hint_watermark - 64'($urandom_range(5000, 1)) : 64'd0;
      end else if (r < 80) begin
        return tod + 64'(FUTURE) + margin + 64'($urandom_range(3000, 1));
      end else if (r < 95) begin
        return tod + 64'(FUTURE) + margin + 64'd1;
      end else if (r == 95 && !limit_used && $urandom_range(49) == 0) begin
        // Once per test the gateway jumps to exactly the future limit, which
        // is still valid, and stays there.
        limit_used = 1'b1;
        gateway_ts = tod + 64'(FUTURE);
        return gateway_ts;
      end else if (r < 130) begin
        return hint_watermark;
      end else if (r < 140) begin
        return {$urandom, $urandom};
      end
      gateway_ts += 64'($urandom_range(4));
      if (limit_used && gateway_ts > tod + 64'(FUTURE)) gateway_ts = tod + 64'(FUTURE);
      return gateway_ts;
    endfunction

    function msg_t make(bit [63:0] tod, bit [63:0] hint_watermark, bit [15:0] max_quantity,
                        ingress_model model);
      msg_t      m;
      int        r;
      int        local_index;
      bit        err;
      bit [63:0] edge_ts;

      m = {$urandom, $urandom, $urandom, $urandom, $urandom, $urandom, $urandom, $urandom};
      m.timestamp = next_timestamp(tod, hint_watermark);

      // Type
      r = $urandom_range(99);
      if (settings.heartbeats_only || r < settings.heartbeat_pct) begin
        m.msg_type = MSG_HEARTBEAT;
        return m;
      end
      r = $urandom_range(99);
      if (r < settings.unknown_pct) m.msg_type = chance(30) ? 4'd0 : 4'($urandom_range(15, 7));
      else if (r < 40) m.msg_type = MSG_ADD;
      else if (r < 55) m.msg_type = MSG_CANCEL;
      else if (r < 70) m.msg_type = MSG_REPLACE;
      else if (r < 85) m.msg_type = MSG_MASS_CANCEL;
      else m.msg_type = MSG_CONTROL;

      // Session
      r = $urandom_range(99);
      if (r < settings.other_port_pct) begin
        m.session = {4'(port + $urandom_range(15, 1)), 8'($urandom)};
      end else if (r < settings.other_port_pct + settings.stray_session_pct) begin
        m.session = {4'(port), 8'($urandom)};
      end else begin
        m.session = {4'(port), 8'(pool_index())};
      end
      local_index = m.session[7:0];

      // Now and then a timestamp one ns either side of the last token
      if (settings.settle && chance(40) && model.entry_known[local_index]
          && model.entries[local_index].interval != 0) begin
        edge_ts = model.entries[local_index].tat + 64'(model.entries[local_index].interval) * 16
            - 64'(model.entries[local_index].depth) * 16 + 64'($urandom_range(2)) - 64'd1;
        if (edge_ts >= hint_watermark && {1'b0, edge_ts} <= {1'b0, tod} + FUTURE) begin
          m.timestamp = edge_ts;
        end
      end

      // Fields made valid, then one broken now and then
      err = chance(settings.error_pct);
      case (m.msg_type)
        MSG_ADD: begin
          m.tif = 2'($urandom_range(2));
          m.quantity = 16'($urandom_range(65535, 1));
          if (chance(50)) m.quantity = 16'($urandom_range(int'(max_quantity) + 2, 1));
          m.display = (m.tif == TIF_REST && chance(30)) ? 16'($urandom_range(m.quantity)) : 16'd0;
          if (m.market) m.post_only = 1'b0;
          if (err) begin
            case ($urandom_range(
                4
            ))
              0: m.quantity = 0;
              1: m.display = m.quantity + 16'd1;
              2: m.tif = 2'd3;
              3: {m.market, m.post_only} = 2'b11;
              default: begin
                m.tif = 2'($urandom_range(2, 1));
                m.display = 16'($urandom_range(65535, 1));
              end
            endcase
          end
        end
        MSG_CANCEL, MSG_REPLACE: begin
          m.order_id[31:26] = err ? 6'($urandom_range(63, 1)) : 6'd0;
        end
        MSG_CONTROL: begin
          m.action = 2'($urandom_range(2));
          if (chance(settings.kill_pct)) m.action = CTL_KILL_SESSION;
          if (m.action == CTL_KILL_SESSION) begin
            m.order_id[11:0] = {4'(port), 8'(chance(settings.kill_pct) ? pool_index() : $urandom)};
          end
          if (!err && m.action == CTL_SET_REFERENCE) m.scope = 1'b0;
          if (err) begin
            if (chance(33)) m.action = 2'd3;
            else if (chance(50)) begin
              m.action = CTL_SET_REFERENCE;
              m.scope  = 1'b1;
            end else begin
              m.action = CTL_KILL_SESSION;
              m.order_id[11:8] = 4'(port + $urandom_range(15, 1));
            end
          end
        end
        MSG_MASS_CANCEL: begin
          if (m.scope == SCOPE_SESSION) m.order_id[11:0] = m.session;
          else if (model.entry_known[local_index])
            m.order_id[11:0] = model.entries[local_index].firm;
          else m.order_id[11:0] = 12'($urandom_range(3));
          if (err) m.order_id[11:0] = m.order_id[11:0] ^ 12'($urandom_range(4095, 1));
        end
        default: ;
      endcase
      return m;
    endfunction

  endclass

  // ==========================================================================
  // Environment
  // ==========================================================================

  typedef enum int {
    EVENT_NONE,
    EVENT_BEAT,
    EVENT_RAISE
  } event_e;

  // A standby test loads the tables, takes the primary's records, reads
  // every session back and then fails over to normal traffic
  typedef enum int {
    PHASE_LOAD,
    PHASE_REPLAY,
    PHASE_SETTLE,
    PHASE_AUDIT,
    PHASE_PRIMARY
  } phase_e;

  class ingress_env;

    virtual ingress_tb_if tb;
    virtual hsm_axis_if axis;
    virtual hsm_port_if port_vif;
    virtual hsm_cfg_if cfg;
    virtual hsm_table_if #(
        .ADDR_W(TABLE_ADDR_W),
        .DATA_W(TABLE_DATA_W)
    ) table_vif;
    virtual hsm_mirror_if mirror_vif;

    ingress_settings settings;
    ingress_model model;
    ingress_stimulus stimulus;
    int unsigned port;

    longint cycle;
    int errors;

    // Pending event, evaluated the cycle after it was taken
    event_e pending;
    msg_t pending_msg;
    bit [63:0] pending_tod;
    bit [15:0] pending_max_quantity;
    bit [63:0] pending_frontier;

    // Previous cycle samples
    bit last_rst_n;
    bit last_enable;
    bit last_idle;
    bit [63:0] last_watermark;
    longint last_pop_cycle;

    // Source
    bit source_valid;
    msg_t source_msg;
    bit source_taken;
    bit traffic_on;

    // Sink
    int stall_left;

    // Table requests
    typedef struct {
      bit write;
      int addr;
      bit [TABLE_DATA_W-1:0] data;
      bit audit;
    } table_op_t;
    table_op_t              table_queue            [$];
    bit                     table_busy;
    table_op_t              table_op;
    longint                 table_start;
    bit                     table_done;
    longint unsigned        table_acks;
    longint unsigned        table_write_acks;
    longint unsigned        table_reads_checked;
    bit                     ram_count_exact;

    // Snapshots of the entry under a table read, one per cycle
    session_flags_t         snap_flags             [longint];
    session_entry_t         snap_entry             [longint];
    bit                     snap_known             [longint];

    // KILL_SESSION requests
    bit                     kill_pending;
    bit              [11:0] kill_target;
    longint                 kill_start;
    longint unsigned        apb_kills;
    longint unsigned        apb_kills_disabled;
    longint unsigned        apb_kills_busy;
    longint unsigned        apb_kills_after_reset;
    longint                 reset_end_cycle;

    // Counter strobes and the heads they stand for
    longint unsigned        strobes           [3];
    longint unsigned        heads             [3];

    // Mode changes
    int                     reset_left;
    longint                 reset_cycles           [$];
    int                     disable_left;
    bit              [63:0] tod;
    bit              [15:0] max_quantity;

    // Results
    longint unsigned        pops;
    longint unsigned        accepted;
    longint unsigned        latency_probes;
    longint                 probe_cycle;
    longint                 heartbeat_probe_cycle;
    bit              [63:0] heartbeat_probe_ts;
    bit              [63:0] heartbeat_probe_before;
    longint unsigned        heartbeat_probes;
    longint unsigned        resets_done;
    longint unsigned        tready_low_full;
    longint unsigned        offers_after_reset;

    // Standby, session replay and failover. The primary model takes the
    // messages and makes the records; the standby model follows the
    // records as the design applies them, for the reads in between.
    phase_e                 phase;
    ingress_model           primary;
    ingress_model           standby_model;
    ingress_model           reference;
    port_entry_t            replay_queue           [$];
    longint                 replay_due             [$];
    longint                 last_record_cycle;
    int                     settle_quiet;
    bit              [63:0] failover_frontier;
    int                     frontier_hold;
    longint                 failover_raise_cycle;
    bit                     failover_raised;
    longint unsigned        reasons_at_failover    [32];
    longint unsigned        records_sent;
    longint unsigned        records_injected;
    longint unsigned        records_keyed;
    longint unsigned        records_inband_kill;
    longint unsigned        foreign_sent;
    longint unsigned        standby_offers;
    longint unsigned        standby_reads;
    longint unsigned        audit_reads;
    longint unsigned        audit_killed;
    longint unsigned        audit_tat_moved;
    session_entry_t         entries_at_start       [256];

    // Resets in the standby replay, the k-th of them k % 24 cycles after
    // the first record of its round
    int                     replay_resets_done;
    longint                 first_record_cycle;

    function new(int unsigned port_number, ingress_settings test_settings);
      port = port_number;
      settings = test_settings;
      model = new(port);
      stimulus = new(settings, port);
      errors = 0;
      cycle = 0;
      pending = EVENT_NONE;
      probe_cycle = -1;
      heartbeat_probe_cycle = -1;
      ram_count_exact = 1'b1;
      reset_end_cycle = -10;
      phase = (settings.replay_records != 0) ? PHASE_LOAD : PHASE_PRIMARY;
      last_record_cycle = -10;
      failover_raise_cycle = -1;
      replay_resets_done = 0;
      first_record_cycle = -1;
    endfunction

    function void fail(string text);
      errors++;
      $error("cycle %0d: %s", cycle, text);
    endfunction

    // ------------------------------------------------------------------------
    // Start-up values
    // ------------------------------------------------------------------------

    function void setup();
      case (settings.tod_region)
        1: tod = 64'h0000_0000_ffff_f000;
        2: tod = 64'hffff_ffff_c000_0000 - 64'd3000;
        default: tod = {8'h00, 24'($urandom), $urandom};
      endcase
      stimulus.gateway_ts = tod;
      max_quantity = chance(50) ? 16'hffff : 16'($urandom_range(65535, 1000));
      for (int i = 0; i < settings.resets; i++) begin
        reset_cycles.push_back(longint'($urandom_range(settings.cycles - 200, 300)));
      end
      reset_cycles.sort();
      queue_pool_writes();
    endfunction

    function bit chance(int pct);
      return $urandom_range(99) < pct;
    endfunction

    function void queue_pool_writes();
      table_op_t op;
      foreach (stimulus.pool[i]) begin
        op.write = 1'b1;
        op.addr  = stimulus.pool[i];
        op.data  = stimulus.random_table_word(tod);
        // The first four sessions start usable, with every privilege mix
        if (i < 4) begin
          op.data[130:128] = 3'b110;
          op.data[13:12]   = 2'(i);
        end
        table_queue.push_back(op);
      end
    endfunction

    // ------------------------------------------------------------------------
    // Sample at the clock edge
    // ------------------------------------------------------------------------

    task automatic sample ();
      bit                 rst_n;
      bit                 enable;
      bit                 idle;
      bit                 head_valid;
      port_entry_t        head;
      port_entry_t        want;
      bit          [63:0] watermark;

      rst_n = tb.rst_n;
      enable = cfg.port_enable[port];
      idle = tb.idle;
      head_valid = port_vif.head_valid;
      head = port_vif.head;
      watermark = port_vif.watermark;

      if (!rst_n) begin
        if (axis.tready !== 1'b0) fail("TREADY not low in reset");
        if (last_rst_n) resets_done++;
        model.reset();
        pending = EVENT_NONE;
        probe_cycle = -1;
        heartbeat_probe_cycle = -1;
        // A request cut by reset may or may not have reached the RAM
        if (table_busy) begin
          if (table_op.write) model.entry_known[table_op.addr] = 1'b0;
          ram_count_exact = 1'b0;
        end
        table_busy  = 1'b0;
        last_rst_n  = 1'b0;
        last_enable = enable;
        kill_pending = 1'b0;
        if (tb.kill_ack !== 1'b0) fail("kill_ack in reset");
        return;
      end

      // Table access finished this cycle
      if (table_vif.ack) begin
        if (!table_busy) fail("table ack without a request");
        else begin
          table_acks++;
          if (cycle - table_start > (table_op.write ? CSR_WRITE_ACK_MAX : CSR_READ_ACK_MAX)) begin
            fail($sformatf("table ack %0d cycles after the request", cycle - table_start));
          end
          if (table_op.write) begin
            table_write_acks++;
            model.table_write(table_op.addr, table_op.data);
          end else begin
            check_table_read(table_op.addr, table_vif.rdata, cycle - READ_LAG);
            if (table_op.audit) audit_read(table_op.addr, table_vif.rdata);
            if (phase == PHASE_REPLAY) standby_reads++;
          end
        end
        table_busy = 1'b0;
        table_done = 1'b1;
      end

      // Beat or raise taken in the previous cycle
      case (pending)
        EVENT_BEAT: model.take(pending_msg, pending_tod, pending_max_quantity);
        EVENT_RAISE: model.raise(pending_frontier);
        default: ;
      endcase
      pending = EVENT_NONE;

      // Standby records reach the session stage two cycles after their
      // strobe, and the failover raise one cycle after the failover
      while (replay_due.size() != 0 && replay_due[0] == cycle) begin
        void'(replay_due.pop_front());
        model.replay(replay_queue.pop_front());
      end
      if (cycle == failover_raise_cycle) model.raise(failover_frontier);

      // Kill injected in the previous cycle, in the place of a beat
      if (tb.kill_ack === 1'b1) begin
        if (!kill_pending) fail("kill_ack without a request");
        else begin
          model.inject(kill_target);
          apb_kills++;
          if (!last_enable) apb_kills_disabled++;
          if (model.expected.size() > 1) apb_kills_busy++;
          if (kill_start == reset_end_cycle) apb_kills_after_reset++;
          heartbeat_probe_cycle = -1;
        end
        kill_pending = 1'b0;
      end else if (tb.kill_ack !== 1'b0) begin
        fail("kill_ack unknown");
      end
      if (kill_pending && cycle - kill_start > KILL_ACK_MAX && model.expected.size() < 200) begin
        fail($sformatf("kill request waiting %0d cycles", cycle - kill_start));
        kill_start = cycle;
      end

      // Counter strobes
      if (port_vif.queued_accepted === 1'b1) strobes[0]++;
      if (port_vif.queued_rejected === 1'b1) strobes[1]++;
      if (port_vif.queued_throttled === 1'b1) strobes[2]++;
      if (port_vif.queued_accepted === 1'b1 && port_vif.queued_rejected === 1'b1) begin
        fail("accepted and rejected strobes together");
      end
      if (port_vif.queued_throttled === 1'b1 && port_vif.queued_rejected !== 1'b1) begin
        fail("throttled strobe without the rejected strobe");
      end

      // Watermark latency of a valid heartbeat taken into an empty port
      if (heartbeat_probe_cycle >= 0) begin
        if (cycle == heartbeat_probe_cycle + 1 && model.watermark != heartbeat_probe_ts) begin
          heartbeat_probe_cycle = -1;
        end else if (cycle < heartbeat_probe_cycle + HEARTBEAT_LATENCY
                     && watermark != heartbeat_probe_before) begin
          fail("watermark output moved early after a heartbeat");
          heartbeat_probe_cycle = -1;
        end else if (cycle == heartbeat_probe_cycle + HEARTBEAT_LATENCY) begin
          if (watermark != heartbeat_probe_ts) begin
            fail($sformatf(
                 "watermark output %0h %0d cycles after heartbeat %0h",
                 watermark,
                 HEARTBEAT_LATENCY,
                 heartbeat_probe_ts
                 ));
          end else heartbeat_probes++;
          heartbeat_probe_cycle = -1;
        end
      end

      // Watermark output against the model
      if (last_rst_n && watermark < last_watermark) fail("watermark output decreased");
      if (watermark > model.watermark) begin
        fail($sformatf("watermark output %0h above the model's %0h", watermark, model.watermark));
      end
      if (model.expected.size() != 0 && watermark > model.expected[0].key_ts) begin
        fail($sformatf(
             "watermark output %0h above unreleased key %0h", watermark, model.expected[0].key_ts));
      end
      if (idle && last_idle && last_rst_n && watermark != model.watermark) begin
        fail($sformatf("idle watermark %0h, model %0h", watermark, model.watermark));
      end
      if (idle && model.expected.size() != 0) fail("idle with expected messages");
      if (port_vif.active !== (enable || !idle)) fail("active wrong");

      // Head taken by the sequencer side
      if (port_vif.pop) begin
        if (!head_valid) fail("testbench popped without a head");
        else if (model.expected.size() == 0) fail("FIFO head with nothing expected");
        else begin
          want = model.expected.pop_front();
          if (!want.injected && want.msg.session[11:8] == port) begin
            model.queued_by_session[want.msg.session[7:0]]--;
          end
          heads[0] += (want.msg.verdict == RSN_NONE);
          heads[1] += (want.msg.verdict != RSN_NONE);
          heads[2] += (want.msg.verdict == RSN_THROTTLED);
          if (head !== want) begin
            fail($sformatf(
                 "head mismatch\n  got  key %0h firm %0h pf %0b msg %h\n  want key %0h firm %0h pf %0b msg %h",
                 head.key_ts,
                 head.firm,
                 head.priv_firm,
                 head.msg,
                 want.key_ts,
                 want.firm,
                 want.priv_firm,
                 want.msg
                 ));
          end
          pops++;
          last_pop_cycle = cycle;
        end
      end

      // Latency of a beat taken into an empty port
      if (probe_cycle >= 0) begin
        if (cycle < probe_cycle + LATENCY && head_valid) begin
          fail($sformatf("head after %0d cycles, expected %0d", cycle - probe_cycle, LATENCY));
          probe_cycle = -1;
        end else if (cycle == probe_cycle + LATENCY) begin
          if (!head_valid) fail($sformatf("no head %0d cycles after the beat", LATENCY));
          else latency_probes++;
          probe_cycle = -1;
        end
      end

      // Port held in standby
      if (mirror_vif.standby === 1'b1) begin
        if (axis.tready !== 1'b0) fail("TREADY high in standby");
        if (axis.tvalid) standby_offers++;
        if (head_valid) fail("FIFO head in standby");
        if (port_vif.queued_accepted || port_vif.queued_rejected || port_vif.queued_throttled) begin
          fail("counter strobe in standby");
        end
      end

      // Handshake in this cycle
      if (axis.tready && !enable) fail("TREADY high while disabled");
      if (!last_rst_n && resets_done != 0 && axis.tvalid) offers_after_reset++;
      source_taken = axis.tvalid && axis.tready;
      if (source_taken) begin
        accepted++;
        pending = EVENT_BEAT;
        pending_msg = msg_t'(axis.tdata);
        pending_tod = tb.tod;
        pending_max_quantity = cfg.max_quantity;
        if (idle && probe_cycle < 0 && pending_msg.msg_type != MSG_HEARTBEAT) probe_cycle = cycle;
        if (idle && heartbeat_probe_cycle < 0 && pending_msg.msg_type == MSG_HEARTBEAT
            && watermark == model.watermark && pending_msg.timestamp != watermark && !kill_pending)
            begin
          heartbeat_probe_cycle = cycle;
          heartbeat_probe_ts = pending_msg.timestamp;
          heartbeat_probe_before = watermark;
        end
      end
      if (enable && !(last_enable && last_rst_n)) begin
        if (source_taken) fail("beat taken in the enable rise cycle");
        pending = EVENT_RAISE;
        pending_frontier = port_vif.frontier_ts;
      end

      // Line rate
      if (settings.burst && axis.tvalid && !axis.tready && enable && last_enable && last_rst_n
          && !table_busy && !kill_pending && model.expected.size() < 200) begin
        fail("beat refused at line rate");
      end
      if (axis.tvalid && !axis.tready && enable && last_enable && model.expected.size() >= 200) begin
        tready_low_full++;
      end

      // Entry under a table read as it stands after this cycle's beat
      if (table_busy && !table_op.write) begin
        snap_flags[cycle] = model.flags[table_op.addr];
        snap_entry[cycle] = model.entries[table_op.addr];
        snap_known[cycle] = model.entry_known[table_op.addr];
      end

      last_rst_n = 1'b1;
      last_enable = enable;
      last_idle = idle;
      last_watermark = watermark;
    endtask

    // Read-back after the replay, against the primary itself, or against
    // the standby model where the test wrote the standby's own tables
    function void audit_read(int addr, bit [TABLE_DATA_W-1:0] data);
      session_flags_t got_flags;
      audit_reads++;
      got_flags = session_flags_t'(data[130:128]);
      if (got_flags !== reference.flags[addr]) begin
        fail($sformatf("standby session %0d flags %b, expected %b", addr, got_flags,
                       reference.flags[addr]));
      end
      if (reference.flags[addr].killed) audit_killed++;
      if (reference.entry_known[addr]) begin
        if (data[127:0] !== reference.entries[addr]) begin
          fail($sformatf("standby session %0d entry %h, expected %h", addr, data[127:0],
                         reference.entries[addr]));
        end
        if (reference.entries[addr].tat != entries_at_start[addr].tat) audit_tat_moved++;
      end
    endfunction

    // A read returns the entry as it stood after the beats accepted up to
    // READ_LAG + 1 cycles before its acknowledge
    function void check_table_read(int addr, bit [TABLE_DATA_W-1:0] data, longint at);
      session_flags_t got_flags;
      got_flags = session_flags_t'(data[130:128]);
      if (!snap_flags.exists(at)) begin
        fail($sformatf("table read %0d acknowledged before its snapshot", addr));
        return;
      end
      if (got_flags !== snap_flags[at]) begin
        fail($sformatf("table read %0d flags %b, model %b", addr, got_flags, snap_flags[at]));
      end
      if (snap_known[at]) begin
        table_reads_checked++;
        if (data[127:0] !== snap_entry[at]) begin
          fail($sformatf("table read %0d entry %h, model %h", addr, data[127:0], snap_entry[at]));
        end
      end
    endfunction

    // ------------------------------------------------------------------------
    // Drive between clock edges
    // ------------------------------------------------------------------------

    task automatic drive(bit draining);
      table_op_t op;
      bit        reset_ends;

      // Reset in mid-traffic
      reset_ends = 1'b0;
      if (reset_left > 0) begin
        reset_left--;
        reset_ends = reset_left == 0;
      end else if (!draining && reset_cycles.size() != 0 && cycle >= reset_cycles[0]) begin
        void'(reset_cycles.pop_front());
        reset_left = $urandom_range(4, 1);
      end
      tb.rst_n <= (reset_left == 0);
      if (reset_left == 1) queue_pool_writes();
      if (reset_ends) reset_end_cycle = cycle + 1;

      // KILL_SESSION, held until acknowledged like the register block does.
      // Other ports' request bits toggle freely.
      if (!kill_pending && reset_left == 0 && !draining && phase == PHASE_PRIMARY
          && ((reset_ends && settings.kill_after_reset) || chance(settings.apb_kill_pct))) begin
        start_kill();
      end
      cfg.kill_req <= (16'($urandom) & ~(16'd1 << port)) | (16'(kill_pending) << port);
      cfg.kill_session <= kill_target;

      // Time of day and settings
      tod += 64'($urandom_range(3));
      tb.tod <= tod;
      if (!draining && chance(settings.quantity_change_pct)) begin
        max_quantity = chance(50) ? 16'hffff : 16'($urandom_range(65535, 1));
      end
      cfg.max_quantity <= max_quantity;

      // Port enable and release frontier
      if (disable_left > 0) begin
        disable_left--;
      end else if (!draining && chance(settings.toggle_pct) && $urandom_range(9) == 0) begin
        disable_left = $urandom_range(300, 1);
      end
      cfg.port_enable <= (disable_left == 0) ? (16'd1 << port) : 16'd0;
      case ($urandom_range(
          3
      ))
        0: port_vif.frontier_ts <= model.watermark + 64'($urandom_range(50));
        1:
        port_vif.frontier_ts <= model.watermark - 64'($urandom_range(
            int'(model.watermark > 5000) * 5000
        ));
        default: port_vif.frontier_ts <= tod - 64'($urandom_range(4000));
      endcase
      if (frontier_hold > 0) begin
        frontier_hold--;
        port_vif.frontier_ts <= failover_frontier;
      end

      // Source
      if (source_taken) source_valid = 1'b0;
      source_taken = 1'b0;
      // A beat stays on offer through reset and into its first cycle out
      if (!source_valid && !draining && !(settings.settle && pending != EVENT_NONE)
          && (reset_left != 0 || (traffic_on && !chance(settings.gap_pct)))) begin
        new_beat();
      end
      axis.tvalid <= source_valid;
      axis.tdata  <= source_msg;
      axis.tlast  <= 1'($urandom_range(1));

      // Sink
      if (stall_left > 0) stall_left--;
      else if (!draining && chance(settings.stall_pct) && $urandom_range(9) == 0) begin
        stall_left = $urandom_range(1000, 20);
      end
      port_vif.pop <= port_vif.head_valid && (draining || (stall_left == 0 && chance(
          settings.pop_pct
      )));

      drive_mirror();

      // Table requests
      if (table_done) begin
        table_done = 1'b0;
        table_vif.req <= 1'b0;
      end
      if (!table_busy && tb.rst_n && reset_left == 0) begin
        if (table_queue.size() != 0) begin
          start_table(table_queue.pop_front());
        end else if (!draining && phase inside {PHASE_REPLAY, PHASE_PRIMARY}
                     && chance(settings.csr_pct)) begin
          // A standby only reads, because the primary saw no write, unless
          // the test writes the standby's own tables
          op.write = (phase == PHASE_PRIMARY || settings.standby_writes) && chance(60);
          op.addr  = chance(80) ? stimulus.pool_index() : $urandom_range(255);
          op.data  = stimulus.random_table_word(tod);
          start_table(op);
        end
      end
      if (reset_left != 0) table_vif.req <= 1'b0;
    endtask

    // ------------------------------------------------------------------------
    // Standby records and failover
    // ------------------------------------------------------------------------

    // The primary's next record: an APB kill now and then (a rate per
    // thousand records), or the next message that is not a heartbeat, as
    // the primary's checks leave it
    function port_entry_t next_record();
      port_entry_t record;
      msg_t        m;
      if ($urandom_range(999) < settings.replay_inject_permille) begin
        primary.inject({4'(port), 8'(chance(30) ? stimulus.pool_index() : $urandom)});
      end
      while (primary.expected.size() == 0) begin
        m = stimulus.make(tod, primary.watermark, max_quantity, primary);
        primary.take(m, tod, max_quantity);
      end
      record = primary.expected.pop_front();
      if (!record.injected && record.msg.session[11:8] == port) begin
        primary.queued_by_session[record.msg.session[7:0]]--;
      end
      return record;
    endfunction

    // Record fields while no record is shown, and the records of other
    // ports. Half of them are accepted kills of this port's sessions.
    function port_entry_t other_record();
      port_entry_t record;
      record = PORT_ENTRY_W'({$urandom, $urandom, $urandom, $urandom, $urandom, $urandom, $urandom,
                              $urandom, $urandom, $urandom, $urandom});
      if (chance(50)) begin
        record.msg.msg_type = MSG_CONTROL;
        record.msg.action = CTL_KILL_SESSION;
        record.msg.verdict = RSN_NONE;
        record.msg.order_id[11:0] = {4'(port), 8'(stimulus.pool_index())};
        record.msg.session = {4'(port), 8'(stimulus.pool_index())};
        record.injected = chance(50);
        record.msg.injected = record.injected;
      end
      return record;
    endfunction

    function void compare_models();
      if (model.watermark != primary.watermark) begin
        fail($sformatf("standby model watermark %h, primary %h", model.watermark,
                       primary.watermark));
      end
      if (model.tokens_taken != primary.tokens_taken) begin
        fail($sformatf("standby model took %0d tokens, primary %0d", model.tokens_taken,
                       primary.tokens_taken));
      end
      foreach (primary.flags[i]) begin
        if (model.flags[i] != primary.flags[i]) fail($sformatf("standby model flags %0d", i));
        if (primary.entry_known[i] && model.entries[i] != primary.entries[i]) begin
          fail($sformatf("standby model entry %0d", i));
        end
      end
    endfunction

    task automatic drive_mirror();
      port_entry_t record;
      table_op_t   op;

      mirror_vif.replay_valid <= 1'b0;
      mirror_vif.failover <= 1'b0;
      if (settings.replay_records == 0) return;
      mirror_vif.replay_port <= 4'($urandom);
      mirror_vif.replay <= other_record();

      case (phase)
        PHASE_LOAD: begin
          if (table_queue.size() == 0 && !table_busy) begin
            primary = model.clone();
            entries_at_start = model.entries;
            phase = PHASE_REPLAY;
          end
        end

        // At most one record every second cycle, over all ports
        PHASE_REPLAY: begin
          if (cycle - last_record_cycle >= 2 && !chance(settings.replay_gap_pct)) begin
            last_record_cycle = cycle;
            mirror_vif.replay_valid <= 1'b1;
            if (chance(settings.foreign_pct)) begin
              foreign_sent++;
              mirror_vif.replay_port <= 4'(port + $urandom_range(15, 1));
            end else begin
              record = next_record();
              if (first_record_cycle < 0) first_record_cycle = cycle;
              mirror_vif.replay_port <= 4'(port);
              mirror_vif.replay <= record;
              replay_queue.push_back(record);
              replay_due.push_back(cycle + 3);
              records_sent++;
              if (record.injected) records_injected++;
              if (record.key_ts != record.msg.timestamp) records_keyed++;
              if (!record.injected && record.msg.verdict == RSN_NONE
                  && record.msg.msg_type == MSG_CONTROL && record.msg.action == CTL_KILL_SESSION)
                records_inband_kill++;
              if (records_sent == longint'(settings.replay_records)) begin
                phase = PHASE_SETTLE;
                settle_quiet = 0;
              end
            end
          end
          reset_in_replay();
        end

        // Read every session back once the last record has landed
        PHASE_SETTLE: begin
          if (replay_due.size() == 0 && tb.idle && !table_busy && table_queue.size() == 0) begin
            settle_quiet++;
          end else begin
            settle_quiet = 0;
          end
          if (settle_quiet >= 8) begin
            reference = settings.standby_writes ? model : primary;
            for (int i = 0; i < 256; i++) begin
              op.write = 1'b0;
              op.addr  = i;
              op.data  = '0;
              op.audit = 1'b1;
              table_queue.push_back(op);
            end
            phase = PHASE_AUDIT;
          end
        end

        // Failover, with the frontier held while the port samples it
        PHASE_AUDIT: begin
          if (table_queue.size() == 0 && !table_busy) begin
            if (port_vif.watermark != primary.watermark) begin
              fail($sformatf("standby watermark %h, primary %h", port_vif.watermark,
                             primary.watermark));
            end
            standby_model = model;
            if (!settings.standby_writes) begin
              compare_models();
              primary.entry_reads = model.entry_reads;
              model = primary;
            end
            reasons_at_failover = model.reasons;
            if (settings.failover_raise) begin
              failover_frontier = model.watermark + 64'($urandom_range(20000, 1));
            end else begin
              failover_frontier = model.watermark
                  - 64'($urandom_range(int'(model.watermark > 20000) * 20000));
            end
            failover_raised = failover_frontier > model.watermark;
            frontier_hold = 4;
            failover_raise_cycle = cycle + 3;
            last_pop_cycle = cycle;
            mirror_vif.failover <= 1'b1;
            mirror_vif.standby <= 1'b0;
            phase = PHASE_PRIMARY;
          end
        end
        default: ;
      endcase
    endtask

    // A reset of one cycle, at the record strobe or up to 23 cycles after
    // it, drops the records in flight. The port goes back to standby once
    // its tables are loaded again, and the replay starts over.
    task automatic reset_in_replay();
      if (replay_resets_done >= settings.replay_resets || first_record_cycle < 0
          || cycle != first_record_cycle + replay_resets_done % 24) begin
        return;
      end
      replay_resets_done++;
      reset_left = 1;
      tb.rst_n <= 1'b0;
      table_vif.req <= 1'b0;
      queue_pool_writes();
      replay_queue.delete();
      replay_due.delete();
      first_record_cycle = -1;
      records_sent = 0;
      records_injected = 0;
      records_keyed = 0;
      records_inband_kill = 0;
      phase = PHASE_LOAD;
    endtask

    function void start_kill();
      kill_pending = 1'b1;
      kill_start = cycle + 1;
      kill_target = {4'(port), 8'(chance(70) ? stimulus.pool_index() : $urandom)};
    endfunction

    task automatic start_table(table_op_t op);
      snap_flags.delete();
      snap_entry.delete();
      snap_known.delete();
      table_op = op;
      table_busy = 1'b1;
      table_start = cycle + 1;
      table_vif.req <= 1'b1;
      table_vif.write <= op.write;
      table_vif.addr <= op.addr[7:0];
      table_vif.wdata <= op.write ? op.data : TABLE_DATA_W'({$urandom, $urandom, $urandom, $urandom, $urandom});
    endtask

    function void new_beat();
      source_valid = 1'b1;
      source_msg   = stimulus.make(tod, model.watermark, max_quantity, model);
    endfunction

    // ------------------------------------------------------------------------
    // Test body
    // ------------------------------------------------------------------------

    task automatic run();
      longint limit;
      int     quiet;

      setup();
      tb.rst_n <= 1'b0;
      tb.tod <= tod;
      axis.tvalid <= 1'b0;
      axis.tdata <= '0;
      axis.tlast <= 1'b0;
      port_vif.pop <= 1'b0;
      port_vif.frontier_ts <= '0;
      cfg.run <= 1'b1;
      cfg.port_enable <= 16'd1 << port;
      cfg.max_quantity <= max_quantity;
      cfg.kill_req <= '0;
      cfg.kill_session <= '0;
      mirror_vif.standby <= phase != PHASE_PRIMARY;
      mirror_vif.replay_valid <= 1'b0;
      mirror_vif.replay_port <= '0;
      mirror_vif.replay <= '0;
      mirror_vif.failover <= 1'b0;
      table_vif.req <= 1'b0;
      table_vif.write <= 1'b0;
      table_vif.addr <= '0;
      table_vif.wdata <= '0;
      last_rst_n = 1'b0;
      repeat (4) @(posedge tb.clk);
      @(negedge tb.clk);
      tb.rst_n <= 1'b1;
      reset_end_cycle = 1;
      if (settings.kill_after_reset) begin
        start_kill();
        cfg.kill_req <= 16'd1 << port;
        cfg.kill_session <= kill_target;
      end

      // Traffic, started once the session pool is loaded
      limit = settings.cycles;
      while (cycle < limit || phase != PHASE_PRIMARY) begin
        if (cycle > limit + 100000) $fatal(1, "watchdog: standby phases did not end");
        @(posedge tb.clk);
        cycle++;
        sample ();
        @(negedge tb.clk);
        if (!traffic_on && table_queue.size() == 0 && !table_busy) traffic_on = 1'b1;
        drive(1'b0);
        if (cycle - last_pop_cycle > 5000 && model.expected.size() != 0) begin
          $fatal(1, "watchdog: no FIFO head taken for 5000 cycles");
        end
      end

      // Drain until the port is idle and nothing is expected
      quiet = 0;
      limit = cycle + 20000;
      while (quiet < 20) begin
        @(posedge tb.clk);
        cycle++;
        sample ();
        @(negedge tb.clk);
        drive(1'b1);
        if (tb.idle && model.expected.size() == 0 && !table_busy && reset_left == 0 && !kill_pending)
          quiet++;
        else quiet = 0;
        if (cycle > limit) $fatal(1, "watchdog: port did not drain");
      end

      finish();
    endtask

    function void finish_replay();
      if (records_sent < longint'(settings.replay_records)) fail("fewer records than asked for");
      if (replay_resets_done < settings.replay_resets) begin
        fail($sformatf("%0d resets in the replay, asked for %0d", replay_resets_done,
                       settings.replay_resets));
      end
      if (audit_reads != 256) fail($sformatf("%0d sessions read back, expected 256", audit_reads));
      if (settings.require_replay) begin
        if (standby_model.replay_tokens == 0) fail("no token taken by a record");
        if (audit_tat_moved == 0) fail("no token state moved by the records");
        if (records_inband_kill == 0) fail("no in-band kill among the records");
        if (settings.replay_inject_permille != 0 && records_injected == 0) fail("no injected kill record");
        if (records_keyed == 0) fail("no record ordered by the watermark");
        if (foreign_sent == 0) fail("no record of another port");
        if (standby_offers == 0) fail("no beat offered in standby");
        if (settings.csr_pct != 0 && standby_reads == 0) fail("no table read between records");
        if (settings.failover_raise && !failover_raised) fail("failover did not raise the watermark");
        if (settings.standby_writes && standby_model.replay_over == 0) begin
          fail("no record took a token that the standby's own bucket lacked");
        end
        if (model.reasons[RSN_THROTTLED] == reasons_at_failover[RSN_THROTTLED]) begin
          fail("no message throttled after failover");
        end
        if (model.reasons[RSN_SESSION_KILLED] == reasons_at_failover[RSN_SESSION_KILLED]) begin
          fail("no message of a killed session after failover");
        end
        if (model.reasons[RSN_TS_BEHIND] == reasons_at_failover[RSN_TS_BEHIND]) begin
          fail("no message behind the watermark after failover");
        end
      end
      $display("ingress: %0d records (%0d injected, %0d in-band kills, %0d keyed), %0d of others",
               records_sent, records_injected, records_inband_kill, records_keyed, foreign_sent);
      $display("ingress: standby took %0d tokens (%0d past its own bucket), marked %0d kills",
               standby_model.replay_tokens, standby_model.replay_over, standby_model.replay_kills);
      $display("ingress: %0d table reads between records", standby_reads);
      $display("ingress: read back %0d sessions, %0d killed, %0d token states moved",
               audit_reads, audit_killed, audit_tat_moved);
      $display("ingress: %0d beats offered in standby, failover raise %0b", standby_offers,
               failover_raised);
      $display("ingress: after failover throttled %0d, killed %0d, behind %0d",
               model.reasons[RSN_THROTTLED] - reasons_at_failover[RSN_THROTTLED],
               model.reasons[RSN_SESSION_KILLED] - reasons_at_failover[RSN_SESSION_KILLED],
               model.reasons[RSN_TS_BEHIND] - reasons_at_failover[RSN_TS_BEHIND]);
    endfunction

    function void finish();
      longint unsigned session_ram;
      longint unsigned fifo_ram;
      longint unsigned token_reads;
      longint unsigned token_writes;

      session_ram = hsm_ram_stats_pkg::total("u_session_ram");
      fifo_ram = hsm_ram_stats_pkg::total("u_fifo");
      token_reads = 0;
      token_writes = 0;
      foreach (hsm_ram_stats_pkg::reads[path]) begin
        if (hsm_ram_stats_pkg::contains(path, "u_token_ram")) token_reads += hsm_ram_stats_pkg::reads[path];
      end
      foreach (hsm_ram_stats_pkg::writes[path]) begin
        if (hsm_ram_stats_pkg::contains(path, "u_token_ram")) token_writes += hsm_ram_stats_pkg::writes[path];
      end

      // Token RAM: a write for every token taken and every table write, and
      // at most one read per entry read or table read
      if (ram_count_exact && settings.resets == 0) begin
        if (token_writes != model.tokens_taken + table_write_acks) begin
          fail($sformatf("token RAM writes %0d, expected %0d tokens and %0d table writes",
                         token_writes, model.tokens_taken, table_write_acks));
        end
      end
      if (token_reads > model.entry_reads + table_acks - table_write_acks) begin
        fail($sformatf("token RAM reads %0d above the entry and table reads", token_reads));
      end

      // Counter strobes, one per message queued
      if (settings.resets == 0) begin
        foreach (strobes[i]) begin
          if (strobes[i] != heads[i]) begin
            fail($sformatf("counter strobe %0d seen %0d times for %0d heads", i, strobes[i], heads[i]));
          end
        end
      end

      if (port_vif.watermark != model.watermark) fail("final watermark differs from the model");
      if (ram_count_exact && session_ram != model.entry_reads + table_acks) begin
        fail($sformatf(
             "session RAM accesses %0d, expected %0d reads and %0d table accesses",
             session_ram,
             model.entry_reads,
             table_acks
             ));
      end
      if (settings.heartbeats_only) begin
        if (fifo_ram != 0) fail("port FIFO RAM enabled with heartbeats only");
        if (session_ram != table_acks) fail("session RAM enabled by heartbeats");
        if (model.heartbeats_valid == 0) fail("no valid heartbeat seen");
      end
      if (settings.require_reasons) begin
        foreach (model.reasons[r]) begin
          if (r inside {RSN_NONE, RSN_UNKNOWN_TYPE, RSN_WRONG_PORT, RSN_SESSION_UNCONFIGURED,
                        RSN_SESSION_DISABLED, RSN_SESSION_KILLED, RSN_NO_PRIVILEGE, RSN_BAD_FIELD,
                        RSN_THROTTLED, RSN_TS_BEHIND, RSN_TS_AHEAD, RSN_QTY_LIMIT}
            && model.reasons[r] == 0) begin
            fail($sformatf("verdict %0d never produced", r));
          end
        end
      end
      if (settings.resets != 0 && resets_done < settings.resets)
        fail("fewer resets than asked for");
      if (settings.resets != 0 && offers_after_reset < resets_done) begin
        fail("a reset ended without a beat on offer");
      end
      if (settings.require_latency && (latency_probes == 0 || heartbeat_probes == 0)) begin
        fail("latency never measured");
      end
      if (settings.require_full && tready_low_full == 0) fail("port FIFO never filled");
      if (settings.heartbeats_only && token_reads + token_writes > table_acks) begin
        fail("token RAM enabled by heartbeats");
      end
      if (settings.require_throttle) begin
        if (model.bucket_full == 0) fail("no token taken from a full bucket");
        if (model.bucket_jump == 0) fail("no timestamp jump past the bucket depth");
        if (model.bucket_last_token == 0) fail("no last token taken");
        if (model.bucket_short == 0) fail("no message refused one ns short of a token");
        if (model.bucket_never == 0) fail("no bucket shallower than one token");
        if (model.reasons[RSN_THROTTLED] == 0) fail("no message throttled");
      end
      if (settings.require_throttled && (model.reasons[RSN_THROTTLED] == 0 || model.tokens_taken == 0))
        begin
        fail("throttle never both took a token and refused one");
      end
      if (settings.require_kills) begin
        if (model.kills_set == 0) fail("no in-band kill accepted");
        if (model.kills_idle == 0) fail("no kill of a session without queued messages");
        if (model.killed_behind == 0) fail("no message killed behind its own queued messages");
        if (model.kills_refused[RSN_NO_PRIVILEGE] == 0) fail("no kill refused for privilege");
        if (model.kills_refused[RSN_BAD_FIELD] == 0) fail("no kill of another port refused");
      end
      if (settings.apb_kill_pct != 0) begin
        if (apb_kills_busy == 0) fail("no KILL_SESSION while the port was busy");
        if (settings.toggle_pct != 0 && apb_kills_disabled == 0) begin
          fail("no KILL_SESSION while the port was disabled");
        end
      end
      if (settings.kill_after_reset && apb_kills_after_reset == 0) begin
        fail("no KILL_SESSION in the first cycle after a reset");
      end
      if (pops == 0 && !settings.heartbeats_only) fail("no message reached the FIFO head");
      if (settings.replay_records != 0) finish_replay();

      $display(
          "ingress: %0d cycles, %0d beats, %0d messages, %0d heartbeats (%0d valid), %0d heads",
          cycle, accepted, model.messages, model.heartbeats, model.heartbeats_valid, pops);
      $display("ingress: %0d table accesses (%0d entry reads checked), %0d resets, %0d raises",
               table_acks, table_reads_checked, resets_done, model.raises);
      $display("ingress: %0d beats offered in the first cycle after a reset", offers_after_reset);
      $display("ingress: %0d latency probes, %0d heartbeat probes, %0d full-FIFO refusals",
               latency_probes, heartbeat_probes, tready_low_full);
      $display("ingress: session RAM %0d accesses, FIFO RAM %0d accesses", session_ram, fifo_ram);
      $display("ingress: verdicts none %0d unknown %0d port %0d unconf %0d disabled %0d killed %0d",
               model.reasons[0], model.reasons[1], model.reasons[2], model.reasons[3],
               model.reasons[4], model.reasons[5]);
      $display("ingress: verdicts privilege %0d field %0d behind %0d ahead %0d quantity %0d",
               model.reasons[6], model.reasons[7], model.reasons[9], model.reasons[10],
               model.reasons[11]);
      $display("ingress: throttled %0d, tokens %0d, full %0d, jump %0d, last %0d, short %0d, never %0d",
               model.reasons[RSN_THROTTLED], model.tokens_taken, model.bucket_full,
               model.bucket_jump, model.bucket_last_token, model.bucket_short, model.bucket_never);
      $display("ingress: kills set %0d (%0d idle), refused privilege %0d field %0d, killed behind %0d",
               model.kills_set, model.kills_idle, model.kills_refused[RSN_NO_PRIVILEGE],
               model.kills_refused[RSN_BAD_FIELD], model.killed_behind);
      $display("ingress: KILL_SESSION %0d (%0d busy, %0d disabled, %0d after reset)", apb_kills,
               apb_kills_busy, apb_kills_disabled, apb_kills_after_reset);
      $display("ingress: token RAM %0d reads %0d writes, strobes %0d %0d %0d", token_reads,
               token_writes, strobes[0], strobes[1], strobes[2]);
      if (errors == 0) $display("TEST PASSED");
      else $display("TEST FAILED (%0d errors)", errors);
    endfunction

  endclass

endpackage
