// ============================================================================
// hsm_ingress.sv : order-entry port checks, session table and FIFO
// ============================================================================

module hsm_ingress
  import hsm_pkg::*;
#(
    parameter int PORT = 0
) (
    input  logic                          clk,
    input  logic                          rst_n,
    input  logic               [TS_W-1:0] tod,
           hsm_axis_if.sink               axis,
           hsm_port_if.ingress            port,
           hsm_mirror_if.ingress          mirror,
           hsm_cfg_if.ingress             cfg,
           hsm_table_if.unit              session_table,
    output logic                          kill_ack,
    output logic                          idle
);

  // ==========================================================================
  // Sizes
  // ==========================================================================

  localparam int FIFO_COUNT_W = $clog2(PORT_FIFO_DEPTH + 3);
  localparam int PIPE_MESSAGES = 3;
  localparam int ACCEPT_LIMIT = PORT_FIFO_DEPTH - PIPE_MESSAGES;
  localparam int CSR_WAIT_LIMIT = 3;
  localparam int CSR_WAIT_W = 2;
  localparam int CONFIG_W = SESSION_ENTRY_W - TS_W;
  localparam int CONFIG_SLICES = 2;
  localparam int CONFIG_SLICE_W = CONFIG_W / CONFIG_SLICES;
  localparam int FLAGS_W = $bits(session_flags_t);
  localparam int FLAG_ROWS = 16;
  localparam int ROW_SESSIONS = SESSIONS_PER_PORT / FLAG_ROWS;
  localparam int ROW_W = $clog2(FLAG_ROWS);
  localparam int COLUMN_W = $clog2(ROW_SESSIONS);
  localparam logic [PORT_W-1:0] OWN_PORT = PORT_W'(PORT);
  localparam int TOD_SPLIT = (TS_W + FUTURE_LIMIT_LOG2) / 2;
  localparam int TOD_LOW_W = TOD_SPLIT - FUTURE_LIMIT_LOG2;
  localparam int TOD_HIGH_W = TS_W - TOD_SPLIT;

  // Exact 64-bit a < b; both halves are compared in parallel
  function automatic logic ts_less(logic [TS_W-1:0] a, logic [TS_W-1:0] b);
    logic high_less;
    logic high_equal;
    logic low_less;
    high_less  = a[TS_W-1:TS_W/2] < b[TS_W-1:TS_W/2];
    high_equal = a[TS_W-1:TS_W/2] == b[TS_W-1:TS_W/2];
    low_less   = a[TS_W/2-1:0] < b[TS_W/2-1:0];
    return high_less || (high_equal && low_less);
  endfunction

  // ==========================================================================
  // Declarations
  // ==========================================================================

  // Clock gates
  logic                                 control_load;
  logic                                 control_clk;
  logic                                 window_load;
  logic                                 window_clk;

  // Port enable and frontier raise
  logic                                 enable;
  logic                                 enable_q;
  logic                                 raise;

  // Standby and session replay
  logic                                 replay_pending;
  msg_t                                 replay_msg;
  logic           [           TS_W-1:0] replay_key;
  logic                                 replay_token;
  logic                                 replay_kill;
  logic                                 lift;
  logic                                 failover_pending;
  logic                                 held;

  // Kill injection
  logic                                 kill_request;
  logic                                 inject;
  msg_t                                 kill_msg;
  logic                                 kill_ack_q;

  // Accept
  logic                                 room;
  logic                                 tvalid;
  logic                                 tready;
  logic                                 accept;
  logic                                 decode_load;
  logic                                 body_load;
  msg_t                                 beat;
  logic                                 beat_heartbeat;

  // Decode stage
  logic                                 decode_valid;
  logic                                 decode_raise;
  logic                                 decode_inject;
  logic                                 decode_replay;
  logic                                 decode_token;
  logic                                 decode_kill;
  logic           [                3:0] decode_type;
  logic           [           TS_W-1:0] decode_timestamp;
  logic           [           TS_W-1:0] decode_tod;
  msg_t                                 decode_body;
  msg_t                                 decode_msg;
  logic           [             TS_W:0] future_limit;
  logic           [        TOD_LOW_W:0] tod_low_next;
  logic           [       TOD_HIGH_W:0] tod_high_next;
  logic           [       TOD_HIGH_W:0] tod_high;
  logic                                 decode_qty_over;
  logic                                 is_add;
  logic                                 is_cancel;
  logic                                 is_replace;
  logic                                 is_mass;
  logic                                 is_control;
  logic                                 is_kill;
  logic                                 is_heartbeat;
  logic                                 type_known;
  logic                                 own_port;
  logic           [LOCAL_SESSION_W-1:0] local_session;
  session_flags_t                       flags;
  logic           [      SESSION_W-1:0] target;
  logic                                 entry_read;
  logic                                 before_kill;
  logic           [       REASON_W-1:0] early_reason;
  logic                                 add_bad;
  logic                                 order_bad;
  logic                                 control_bad;
  logic                                 mass_session_bad;

  // Check stage
  logic                                 check_valid;
  logic                                 check_message;
  logic                                 check_inject;
  logic                                 check_replay;
  logic           [           TS_W-1:0] check_timestamp;
  logic           [             TS_W:0] check_limit;
  msg_t                                 check_body;
  msg_t                                 check_msg;
  logic           [LOCAL_SESSION_W-1:0] check_session;
  logic           [       REASON_W-1:0] check_early_reason;
  logic                                 check_before_kill;
  logic                                 check_killed;
  logic                                 check_kill;
  logic                                 ahead;
  logic                                 check_field_bad;
  logic                                 check_mass_by_firm;
  logic                                 check_control;
  logic                                 check_qty_limit;
  logic                                 check_entry_read;
  // The token state of the entry is kept apart
  /* verilator lint_off UNUSEDSIGNAL */
  session_entry_t                       session_entry;
  /* verilator lint_on UNUSEDSIGNAL */
  logic           [         FIRM_W-1:0] entry_firm;
  logic                                 entry_priv_firm;
  logic                                 entry_priv_control;
  logic                                 behind;
  logic                                 ts_valid;
  logic                                 firm_bad;
  logic                                 no_privilege;
  logic                                 killed_now;
  logic           [       REASON_W-1:0] verdict;
  logic           [           TS_W-1:0] key_ts;
  port_entry_t                          check_entry;
  logic                                 kill_cancel;
  logic           [LOCAL_SESSION_W-1:0] check_target;

  // Watermarks
  logic           [           TS_W-1:0] watermark;
  logic           [           TS_W-1:0] watermark_out;
  logic                                 watermark_stale;
  logic                                 drained;

  // Push stage
  logic                                 push_valid;
  logic                                 push_replay;
  port_entry_t                          push_entry;
  logic                                 push_before_kill;
  logic                                 push_kill;
  logic                                 push_kill_match;
  logic           [LOCAL_SESSION_W-1:0] push_target;
  logic                                 push_killed;
  logic                                 push_pass;
  logic                                 push_throttled;
  logic           [       REASON_W-1:0] push_verdict;
  logic                                 kill_set;
  logic                                 kill_keep;
  port_entry_t                          fifo_entry;

  // Kill of the last push, marked one cycle late and forwarded meanwhile
  logic                                 last_kill;
  logic                                 last_kill_mark;
  logic           [LOCAL_SESSION_W-1:0] last_kill_target;
  logic                                 kill_now;

  // FIFO
  logic                                 fifo_in_ready;
  logic           [   PORT_ENTRY_W-1:0] fifo_head;
  logic                                 head_valid;
  port_entry_t                          head;
  logic                                 pop;
  logic           [   FIFO_COUNT_W-1:0] fifo_count;

  // Counter strobes
  logic                                 queued_accepted;
  logic                                 queued_rejected;
  logic                                 queued_throttled;

  // Session table
  session_flags_t [   ROW_SESSIONS-1:0] session_flags      [FLAG_ROWS];
  session_flags_t [   ROW_SESSIONS-1:0] row_next           [FLAG_ROWS];
  logic           [      FLAG_ROWS-1:0] row_load;
  session_flags_t                       read_flags;
  logic                                 table_req;
  logic                                 table_write;
  logic           [LOCAL_SESSION_W-1:0] table_addr;
  session_flags_t                       table_wflags;
  logic                                 csr_grant;
  logic                                 csr_write;
  logic                                 csr_busy;
  logic                                 csr_ack;
  logic                                 csr_read_check;
  logic                                 csr_read_take;
  logic                                 csr_read_ack;
  logic                                 table_ack;
  logic           [     CSR_WAIT_W-1:0] csr_wait;
  logic                                 csr_waiting;
  logic                                 csr_urgent;
  logic           [       CONFIG_W-1:0] csr_config;
  logic                                 window_read_done;
  logic           [           TS_W-1:0] window_read_tat;
  session_flags_t                       read_flags_q;
  logic           [           TS_W-1:0] read_tat_q;
  logic                                 ram_ce;
  logic           [  CONFIG_SLICES-1:0] ram_we;
  logic           [LOCAL_SESSION_W-1:0] ram_addr;
  logic           [       CONFIG_W-1:0] ram_rdata;

  // Inputs read only by the bound checker
  /* verilator lint_off UNUSEDSIGNAL */
  logic                                 unused;
  /* verilator lint_on UNUSEDSIGNAL */

  // ==========================================================================
  // Clock gates
  // ==========================================================================

  // The stage valids and kill flags share one gate, and the handshake of
  // the session table window another. Each gate is open while any of its
  // flops may load, and in reset. Synthesis leaves these one-bit enables
  // without a gate.
  assign control_load = decode_load || decode_valid || check_valid || push_valid || push_replay
      || watermark_stale || kill_ack_q || last_kill || !rst_n;

  hsm_clock_gate u_control_gate (
      .clk      (clk),
      .enable   (control_load),
      .gated_clk(control_clk)
  );

  assign window_load = table_req || csr_busy || csr_ack || csr_read_take || csr_read_ack
      || (csr_wait != '0) || !rst_n;

  hsm_clock_gate u_window_gate (
      .clk      (clk),
      .enable   (window_load),
      .gated_clk(window_clk)
  );

  // ==========================================================================
  // Port enable
  // ==========================================================================

  assign enable = cfg.port_enable[PORT];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      enable_q <= 1'b0;
    end else if ((enable_q != enable) && !replay_pending) begin
      enable_q <= enable;
    end
  end

  // A rising enable (also the first cycle out of reset with the port enabled)
  // sends the release frontier down the pipeline as a watermark update. The
  // beat slot is free in that cycle because TREADY waits for enable_q. A
  // standby record holds the slot first, and the rise then waits a cycle.
  assign raise = rst_n && enable && !enable_q && !replay_pending;

  // ==========================================================================
  // Kill injection
  // ==========================================================================

  // A KILL_SESSION request takes the beat slot of a cycle with TREADY low.
  // It yields to a raise and to a table access that has waited its limit,
  // and it is held off in the cycle of its own acknowledge, while the
  // register block still shows the request. The standby hold keeps it off
  // the slot of a standby record and of the failover raise.
  assign room = fifo_count < FIFO_COUNT_W'(ACCEPT_LIMIT);
  assign kill_request = cfg.kill_req[PORT];
  assign inject = rst_n && kill_request && !kill_ack_q && !raise && !csr_urgent && room && !held;

  always_comb begin
    kill_msg          = '0;
    kill_msg.msg_type = MSG_CONTROL;
    kill_msg.session  = cfg.kill_session;
    kill_msg.action   = CTL_KILL_SESSION;
    kill_msg.injected = 1'b1;
    kill_msg.order_id = ORDER_ID_FIELD_W'(cfg.kill_session);
  end

  always_ff @(posedge control_clk) begin
    if (!rst_n) begin
      kill_ack_q <= 1'b0;
    end else if (kill_ack_q || inject) begin
      kill_ack_q <= inject;
    end
  end

  assign kill_ack = kill_ack_q;

  // ==========================================================================
  // Standby records and failover
  // ==========================================================================

  hsm_ingress_replay #(
      .PORT(PORT)
  ) u_replay (
      .clk             (clk),
      .rst_n           (rst_n),
      .mirror          (mirror),
      .replay_pending  (replay_pending),
      .replay_msg      (replay_msg),
      .replay_key      (replay_key),
      .replay_token    (replay_token),
      .replay_kill     (replay_kill),
      .lift            (lift),
      .failover_pending(failover_pending),
      .held            (held)
  );

  // ==========================================================================
  // Accept
  // ==========================================================================

  assign tready = rst_n && enable && enable_q && room && !(csr_urgent && !csr_grant) && !inject
      && !mirror.standby && !held;
  assign axis.tready = tready;
  assign tvalid = axis.tvalid;
  assign accept = tvalid && tready;
  assign decode_load = accept || raise || inject || lift || replay_pending;
  assign beat = msg_t'(axis.tdata);
  assign beat_heartbeat = beat.msg_type == MSG_HEARTBEAT;
  assign body_load = (accept && !beat_heartbeat) || inject || replay_pending;

  always_ff @(posedge control_clk) begin
    if (!rst_n) begin
      decode_valid <= 1'b0;
    end else if (decode_valid || decode_load) begin
      decode_valid <= decode_load;
    end
  end

  // Time of day and quantity limit are sampled with the beat. A heartbeat
  // or a raise loads only its timestamp, to keep heartbeat traffic cheap.
  // The timestamp is chosen by the registered enable, because a raise is
  // the only load while it is low and a beat needs it high. An injected
  // kill uses neither timestamp nor time of day, and a raise uses no time
  // of day. This keeps the late port enable off the select and off the
  // time of day. A failover raise is the one load with the enable high that
  // takes the frontier, and a standby record brings its own key.
  always_ff @(posedge clk) begin
    if (decode_load) begin
      decode_raise  <= raise || lift;
      decode_inject <= inject;
      decode_replay <= replay_pending;
      decode_token  <= replay_token;
      decode_kill   <= replay_kill;
      if (inject) begin
        decode_type <= MSG_CONTROL;
      end else if (replay_pending) begin
        decode_type <= replay_msg.msg_type;
      end else begin
        decode_type <= beat.msg_type;
      end
      if (replay_pending) begin
        decode_timestamp <= replay_key;
      end else if (enable_q && !failover_pending) begin
        decode_timestamp <= beat.timestamp;
      end else begin
        decode_timestamp <= port.frontier_ts;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (accept) begin
      decode_tod <= tod;
    end
  end

  always_ff @(posedge clk) begin
    if (body_load) begin
      decode_body     <= inject ? kill_msg : replay_pending ? replay_msg : beat;
      decode_qty_over <= beat.quantity > cfg.max_quantity;
    end
  end

  always_comb begin
    decode_msg           = decode_body;
    decode_msg.msg_type  = decode_type;
    decode_msg.timestamp = decode_timestamp;
  end

  // ==========================================================================
  // Decode stage
  // ==========================================================================

  // Message type
  assign is_add = decode_msg.msg_type == MSG_ADD;
  assign is_cancel = decode_msg.msg_type == MSG_CANCEL;
  assign is_replace = decode_msg.msg_type == MSG_REPLACE;
  assign is_mass = decode_msg.msg_type == MSG_MASS_CANCEL;
  assign is_control = decode_msg.msg_type == MSG_CONTROL;
  assign is_kill = is_control && (decode_msg.action == CTL_KILL_SESSION);
  assign is_heartbeat = (decode_type == MSG_HEARTBEAT) || decode_raise;
  assign type_known = is_add || is_cancel || is_replace || is_mass || is_control;

  // Session flags
  assign own_port = decode_msg.session[SESSION_W-1-:PORT_W] == OWN_PORT;
  assign local_session = decode_msg.session[LOCAL_SESSION_W-1:0];
  assign flags = session_flags[local_session[LOCAL_SESSION_W-1-:ROW_W]][local_session[COLUMN_W-1:0]];
  assign target = msg_target(decode_msg);

  // An injected kill passes no check and reads no entry. A standby record
  // reads it only where the primary's throttle may have taken a token.
  assign entry_read = rst_n && decode_valid && !is_heartbeat && !decode_inject && own_port
      && flags.configured && (!decode_replay || decode_token);

  // Reasons ahead of the killed check, then the disabled check. The killed
  // check itself is finished in the check stage, where kills still in the
  // pipeline are forwarded.
  always_comb begin
    before_kill = 1'b1;
    if (!type_known) begin
      early_reason = RSN_UNKNOWN_TYPE;
    end else if (!own_port) begin
      early_reason = RSN_WRONG_PORT;
    end else if (!flags.configured) begin
      early_reason = RSN_SESSION_UNCONFIGURED;
    end else begin
      before_kill  = 1'b0;
      early_reason = flags.enabled ? RSN_NONE : RSN_SESSION_DISABLED;
    end
  end

  // Field checks that need no session entry
  assign add_bad = is_add && ((decode_msg.quantity == '0)
      || (decode_msg.display > decode_msg.quantity) || (decode_msg.tif == 2'd3)
      || (decode_msg.market && decode_msg.post_only)
      || ((decode_msg.tif != TIF_REST) && (decode_msg.display != '0)));

  assign order_bad = (is_cancel || is_replace)
      && (decode_msg.order_id[ORDER_ID_FIELD_W-1:ORDER_ID_W] != '0);

  assign control_bad = is_control && ((decode_msg.action == 2'd3)
      || ((decode_msg.action == CTL_SET_REFERENCE) && decode_msg.scope)
      || (is_kill && (target[SESSION_W-1-:PORT_W] != OWN_PORT)));

  assign mass_session_bad = is_mass && (decode_msg.scope == SCOPE_SESSION)
      && (target != decode_msg.session);

  // Future limit, carried to 65 bits so it cannot wrap. Only bits 63:30
  // change, and their two halves are incremented side by side.
  assign tod_low_next = {1'b0, decode_tod[TOD_SPLIT-1:FUTURE_LIMIT_LOG2]} + 1'b1;
  assign tod_high_next = {1'b0, decode_tod[TS_W-1:TOD_SPLIT]} + 1'b1;
  assign tod_high = tod_low_next[TOD_LOW_W] ? tod_high_next : {1'b0, decode_tod[TS_W-1:TOD_SPLIT]};
  assign future_limit = {tod_high, tod_low_next[TOD_LOW_W-1:0], decode_tod[FUTURE_LIMIT_LOG2-1:0]};

  always_ff @(posedge control_clk) begin
    if (!rst_n) begin
      check_valid <= 1'b0;
    end else if (check_valid || decode_valid) begin
      check_valid <= decode_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (decode_valid) begin
      check_message   <= !is_heartbeat;
      check_inject    <= decode_inject;
      check_replay    <= decode_replay;
      check_timestamp <= decode_timestamp;
      check_limit     <= (decode_raise || decode_replay) ? '1 : future_limit;
    end
  end

  always_ff @(posedge clk) begin
    if (decode_valid && !is_heartbeat) begin
      check_body         <= decode_msg;
      check_session      <= local_session;
      check_early_reason <= early_reason;
      check_before_kill  <= before_kill;
      check_killed       <= flags.killed || kill_now;
      check_kill         <= (decode_replay ? decode_kill : is_kill) || decode_inject;
      check_field_bad    <= add_bad || order_bad || control_bad || mass_session_bad;
      check_mass_by_firm <= is_mass && (decode_msg.scope == SCOPE_FIRM);
      check_control      <= is_control;
      check_qty_limit    <= (is_add || is_replace) && decode_qty_over;
      check_entry_read   <= entry_read;
    end
  end

  // ==========================================================================
  // Check stage
  // ==========================================================================

  // Session entry, or zero for a session this port does not hold
  assign session_entry = session_entry_t'({TS_W'(0), ram_rdata});
  assign entry_firm = check_entry_read ? session_entry.firm : '0;
  assign entry_priv_control = check_entry_read && session_entry.priv_control;
  assign entry_priv_firm = check_entry_read && session_entry.priv_firm;

  // Both compares run side by side, each split into 32-bit halves
  assign behind = ts_less(check_timestamp, watermark);
  assign ahead = !check_limit[TS_W] && ts_less(check_limit[TS_W-1:0], check_timestamp);
  assign ts_valid = !behind && !ahead && !check_inject;

  assign firm_bad = check_mass_by_firm && (msg_target(check_body) != entry_firm);
  assign no_privilege = (check_control && !entry_priv_control)
      || (check_mass_by_firm && !entry_priv_firm);

  // A kill two places ahead sets its flag after this message read the flags
  assign killed_now = check_killed || (last_kill_mark && (last_kill_target == check_session));

  always_comb begin
    if (check_inject) begin
      verdict = RSN_NONE;
    end else if (check_before_kill) begin
      verdict = check_early_reason;
    end else if (killed_now) begin
      verdict = RSN_SESSION_KILLED;
    end else if (check_early_reason != RSN_NONE) begin
      verdict = check_early_reason;
    end else if (behind) begin
      verdict = RSN_TS_BEHIND;
    end else if (ahead) begin
      verdict = RSN_TS_AHEAD;
    end else if (check_field_bad || firm_bad) begin
      verdict = RSN_BAD_FIELD;
    end else if (no_privilege) begin
      verdict = RSN_NO_PRIVILEGE;
    end else if (check_qty_limit) begin
      verdict = RSN_QTY_LIMIT;
    end else begin
      verdict = RSN_NONE;
    end
  end

  // An injected kill is ordered at the watermark and leaves it in place
  assign key_ts = ts_valid ? check_timestamp : watermark;

  always_comb begin
    check_msg             = check_body;
    check_msg.timestamp   = check_inject ? watermark : check_timestamp;
    check_msg.verdict     = verdict;
    check_msg.late        = 1'b0;
    check_msg.injected    = check_inject;
    check_entry           = '0;
    check_entry.key_ts    = key_ts;
    check_entry.injected  = check_inject;
    check_entry.priv_firm = entry_priv_firm;
    check_entry.firm      = entry_firm;
    check_entry.msg       = check_msg;
  end

  // A table write of the target granted while a kill is in this stage
  // comes after the kill in port order, but the kill would mark the flag
  // later than the write. The kill gives up its mark instead.
  assign check_target = msg_target(check_body) [LOCAL_SESSION_W-1:0];
  assign kill_cancel  = csr_write && (table_addr == check_target);

  // ==========================================================================
  // Watermarks
  // ==========================================================================

  // Every valid timestamp advances the watermark, accepted or rejected. A
  // raise and a standby record have no time limit, so they take the
  // larger of their key and the watermark.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      watermark <= '0;
    end else if (check_valid && ts_valid) begin
      watermark <= check_timestamp;
    end
  end

  // The output follows only while the FIFO is empty, so it never passes the
  // key of a message that the sequencer cannot see yet. A message in the
  // push stage needs no term here because it is the last one to have moved
  // the watermark, so its key equals it.
  assign drained = fifo_count == '0;

  always_ff @(posedge control_clk) begin
    if (!rst_n) begin
      watermark_stale <= 1'b0;
    end else if (check_valid || watermark_stale) begin
      watermark_stale <= (check_valid && ts_valid) || (watermark_stale && !drained);
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      watermark_out <= '0;
    end else if (drained && watermark_stale) begin
      watermark_out <= watermark;
    end
  end

  assign port.watermark = watermark_out;

  // ==========================================================================
  // Push stage
  // ==========================================================================

  // A standby record stops here. It only updates the token state and the
  // killed flag, and never enters the FIFO.
  always_ff @(posedge control_clk) begin
    if (!rst_n) begin
      push_valid  <= 1'b0;
      push_replay <= 1'b0;
    end else if (push_valid || push_replay || check_valid) begin
      push_valid  <= check_valid && check_message && !check_replay;
      push_replay <= check_valid && check_message && check_replay;
    end
  end

  always_ff @(posedge clk) begin
    if (check_valid && check_message && !check_replay) begin
      push_entry <= check_entry;
      push_before_kill <= check_before_kill;
      push_kill_match <= push_valid && push_kill && (push_target == check_session);
    end
  end

  always_ff @(posedge clk) begin
    if (check_valid && check_message) begin
      push_kill   <= check_kill && !kill_cancel;
      push_target <= check_target;
    end
  end

  // The kill just ahead is in the write-back stage, so its flag comes too
  // late for this message and is forwarded
  assign push_killed = push_kill_match && last_kill && !push_before_kill && !push_entry.injected;

  // Throttle, last of the checks. A standby record that read the entry
  // takes the token the primary took, whatever the bucket holds.
  assign push_pass = (push_valid && !push_entry.injected && !push_killed
      && (push_entry.msg.verdict == RSN_NONE)) || push_replay;

  hsm_ingress_throttle u_throttle (
      .clk             (clk),
      .rst_n           (rst_n),
      .decode_message  (entry_read),
      .message_session (local_session),
      .decode_window   (csr_grant),
      .window_write    (table_write),
      .window_offer    (table_req && table_write && !csr_busy),
      .window_session  (table_addr),
      .window_tat      (session_table.wdata[SESSION_ENTRY_W-1-:TS_W]),
      .check_timestamp (check_timestamp),
      .check_interval  (session_entry.interval),
      .check_depth     (session_entry.depth),
      .push_pass       (push_pass),
      .push_force      (push_replay),
      .push_reject     (push_throttled),
      .window_read_done(window_read_done),
      .window_read_tat (window_read_tat)
  );

  always_comb begin
    if (push_killed) begin
      push_verdict = RSN_SESSION_KILLED;
    end else if (push_throttled) begin
      push_verdict = RSN_THROTTLED;
    end else begin
      push_verdict = push_entry.msg.verdict;
    end
  end

  always_comb begin
    fifo_entry             = push_entry;
    fifo_entry.msg.verdict = push_verdict;
  end

  // An accepted kill marks its target one cycle after it enters the FIFO.
  // A table write of the target in this cycle comes later in port order,
  // so the kill then leaves the flag alone, but it still reaches the
  // message right behind it, which came before the write.
  assign kill_set  = push_kill && ((push_valid && (push_verdict == RSN_NONE)) || push_replay);
  assign kill_keep = !(csr_write && (table_addr == push_target));

  always_ff @(posedge control_clk) begin
    if (!rst_n) begin
      last_kill      <= 1'b0;
      last_kill_mark <= 1'b0;
    end else if (last_kill || kill_set) begin
      last_kill      <= kill_set;
      last_kill_mark <= kill_set && kill_keep;
    end
  end

  // The target loads with every kill in the push stage, refused or not,
  // to keep the throttle's verdict off its enable. It is read only under
  // last_kill_mark, which a refused kill clears.
  always_ff @(posedge clk) begin
    if ((push_valid || push_replay) && push_kill) begin
      last_kill_target <= push_target;
    end
  end

  assign kill_now = last_kill_mark && (last_kill_target == local_session);

  // ==========================================================================
  // Port FIFO
  // ==========================================================================

  hsm_fifo_ram #(
      .WIDTH  (PORT_ENTRY_W),
      .DEPTH  (PORT_FIFO_DEPTH),
      .COUNT_W(FIFO_COUNT_W)
  ) u_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (push_valid),
      .in_ready (fifo_in_ready),
      .in_data  (fifo_entry),
      .out_valid(head_valid),
      .out_ready(pop),
      .out_data (fifo_head),
      .count    (fifo_count)
  );

  assign pop = port.pop;
  assign port.head_valid = head_valid;
  assign head = port_entry_t'(fifo_head);
  assign port.head = head;

  // ==========================================================================
  // Counter strobes
  // ==========================================================================

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      queued_accepted  <= 1'b0;
      queued_rejected  <= 1'b0;
      queued_throttled <= 1'b0;
    end else if (push_valid || queued_accepted || queued_rejected) begin
      queued_accepted  <= push_valid && (push_verdict == RSN_NONE);
      queued_rejected  <= push_valid && (push_verdict != RSN_NONE);
      queued_throttled <= push_valid && push_throttled;
    end
  end

  assign port.queued_accepted = queued_accepted;
  assign port.queued_rejected = queued_rejected;
  assign port.queued_throttled = queued_throttled;

  // ==========================================================================
  // Status
  // ==========================================================================

  assign idle = !decode_valid && !check_valid && !push_valid && !push_replay && !replay_pending
      && !failover_pending && (fifo_count == '0);
  assign port.active = enable || !idle;

  // ==========================================================================
  // Session table window
  // ==========================================================================

  assign table_req = session_table.req;
  assign table_write = session_table.write;
  assign table_addr = session_table.addr;
  assign table_wflags = session_flags_t'(session_table.wdata[SESSION_ENTRY_W+:FLAGS_W]);

  // Traffic has the RAMs first. A request takes the first cycle in which
  // the decode stage holds nothing but a heartbeat, and after CSR_WAIT_LIMIT
  // cycles TREADY drops for one cycle to make such a cycle. A read follows
  // the token state down to the push stage, where its data is registered,
  // and is acknowledged one cycle later.
  //
  // The grant looks at the message type rather than entry_read, and sees
  // the busy cycles of an access as one flop, to keep the session flag
  // lookup off TREADY and the flag write enables.
  assign csr_grant = rst_n && table_req && !csr_busy && !(decode_valid && !is_heartbeat);
  assign csr_write = csr_grant && table_write;
  assign csr_waiting = table_req && !csr_busy && !csr_grant;
  assign csr_urgent = csr_wait == CSR_WAIT_W'(CSR_WAIT_LIMIT);

  always_ff @(posedge window_clk) begin
    if (!rst_n) begin
      csr_wait <= '0;
    end else if (csr_waiting || (csr_wait != '0)) begin
      csr_wait <= !csr_waiting ? '0 : csr_urgent ? csr_wait : csr_wait + 1'b1;
    end
  end

  always_ff @(posedge window_clk) begin
    if (!rst_n) begin
      csr_busy <= 1'b0;
    end else if (csr_busy || csr_grant) begin
      csr_busy <= csr_grant || csr_read_check || csr_read_take;
    end
  end

  always_ff @(posedge window_clk) begin
    if (!rst_n) begin
      csr_ack <= 1'b0;
    end else if (csr_ack || csr_grant) begin
      csr_ack <= csr_grant;
    end
  end

  assign csr_read_check = csr_ack && !table_write;

  always_ff @(posedge window_clk) begin
    if (!rst_n) begin
      csr_read_take <= 1'b0;
    end else if (csr_read_take || csr_read_check) begin
      csr_read_take <= csr_read_check;
    end
  end

  always_ff @(posedge window_clk) begin
    if (!rst_n) begin
      csr_read_ack <= 1'b0;
    end else if (csr_read_ack || csr_read_take) begin
      csr_read_ack <= csr_read_take;
    end
  end

  assign table_ack = (csr_ack && table_write) || csr_read_ack;

  // The entry words of a read are kept because traffic reuses the RAM
  always_ff @(posedge clk) begin
    if (csr_read_check) begin
      csr_config <= ram_rdata;
    end
  end

  assign session_table.ack = table_ack;

  // A read returns the flags and token state as they stand after every
  // beat accepted before its grant
  always_comb begin
    read_flags = session_flags[table_addr[LOCAL_SESSION_W-1-:ROW_W]][table_addr[COLUMN_W-1:0]];
    read_flags.killed = read_flags.killed || (last_kill_mark && (last_kill_target == table_addr));
  end

  // Read data registered at the source. The token state leaves the
  // throttle's pick too late in the cycle to also cross to the register
  // block.
  always_ff @(posedge clk) begin
    if (csr_read_take) begin
      read_flags_q <= read_flags;
      read_tat_q   <= window_read_tat;
    end
  end

  assign session_table.rdata = {read_flags_q, read_tat_q, csr_config};

  // Flags. A table write and a kill mark of one session in one cycle leave
  // the table's value, because the kill was accepted first. The flags are
  // held in rows of 16 sessions with one enable a row, so that synthesis
  // gates the clock of a row that is not written.
  always_comb begin
    for (int r = 0; r < FLAG_ROWS; r++) begin
      row_next[r] = session_flags[r];
      row_load[r] = 1'b0;
      for (int c = 0; c < ROW_SESSIONS; c++) begin
        if (csr_write && (table_addr == LOCAL_SESSION_W'(r * ROW_SESSIONS + c))) begin
          row_next[r][c] = table_wflags;
          row_load[r]    = 1'b1;
        end else if (last_kill_mark
                     && (last_kill_target == LOCAL_SESSION_W'(r * ROW_SESSIONS + c))) begin
          row_next[r][c].killed = 1'b1;
          row_load[r]           = 1'b1;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int i = 0; i < FLAG_ROWS; i++) begin
      if (!rst_n) begin
        session_flags[i] <= '0;
      end else if (row_load[i]) begin
        session_flags[i] <= row_next[i];
      end
    end
  end

  // Entry RAM, the words below the token state
  assign ram_ce   = entry_read || csr_grant;
  assign ram_we   = csr_write ? '1 : '0;
  assign ram_addr = csr_grant ? table_addr : local_session;

  hsm_ram_sp #(
      .DEPTH  (SESSIONS_PER_PORT),
      .SLICE_W(CONFIG_SLICE_W),
      .SLICES (CONFIG_SLICES)
  ) u_session_ram (
      .clk  (clk),
      .ce   (ram_ce),
      .we   (ram_we),
      .addr (ram_addr),
      .wdata(session_table.wdata[CONFIG_W-1:0]),
      .rdata(ram_rdata)
  );

  assign unused = ^{axis.tlast, cfg.run, fifo_in_ready, window_read_done};

endmodule
