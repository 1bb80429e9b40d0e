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
  localparam int ENTRY_SLICES = 4;
  localparam int ENTRY_SLICE_W = SESSION_ENTRY_W / ENTRY_SLICES;
  localparam int FLAGS_W = $bits(session_flags_t);
  localparam logic [PORT_W-1:0] OWN_PORT = PORT_W'(PORT);
  localparam logic [TS_W:0] FUTURE_LIMIT = (TS_W + 1)'(1) << FUTURE_LIMIT_LOG2;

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

  // Port enable and frontier raise
  logic                                 enable;
  logic                                 enable_q;
  logic                                 raise;

  // Accept
  logic                                 tvalid;
  logic                                 tready;
  logic                                 accept;
  logic                                 decode_load;
  msg_t                                 beat;
  logic                                 beat_heartbeat;

  // Decode stage
  logic                                 decode_valid;
  logic                                 decode_raise;
  logic           [                3:0] decode_type;
  logic           [           TS_W-1:0] decode_timestamp;
  logic           [           TS_W-1:0] decode_tod;
  msg_t                                 decode_body;
  msg_t                                 decode_msg;
  logic           [             TS_W:0] future_limit;
  logic                                 decode_qty_over;
  logic                                 is_add;
  logic                                 is_cancel;
  logic                                 is_replace;
  logic                                 is_mass;
  logic                                 is_control;
  logic                                 is_heartbeat;
  logic                                 type_known;
  logic                                 own_port;
  logic           [LOCAL_SESSION_W-1:0] local_session;
  session_flags_t                       flags;
  logic           [      SESSION_W-1:0] target;
  logic                                 entry_read;
  logic           [       REASON_W-1:0] early_reason;
  logic                                 add_bad;
  logic                                 order_bad;
  logic                                 control_bad;
  logic                                 mass_session_bad;

  // Check stage
  logic                                 check_valid;
  logic                                 check_message;
  logic           [           TS_W-1:0] check_timestamp;
  logic           [             TS_W:0] check_limit;
  msg_t                                 check_body;
  msg_t                                 check_msg;
  logic           [       REASON_W-1:0] check_early_reason;
  logic                                 ahead;
  logic                                 check_field_bad;
  logic                                 check_mass_by_firm;
  logic                                 check_control;
  logic                                 check_qty_limit;
  logic                                 check_entry_read;
  // Token state and limits wait for the throttle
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
  logic           [       REASON_W-1:0] verdict;
  logic           [           TS_W-1:0] key_ts;
  port_entry_t                          check_entry;

  // Watermarks
  logic           [           TS_W-1:0] watermark;
  logic           [           TS_W-1:0] watermark_out;
  logic                                 watermark_stale;
  logic                                 drained;

  // Push stage and FIFO
  logic                                 push_valid;
  port_entry_t                          push_entry;
  logic                                 fifo_in_ready;
  logic           [   PORT_ENTRY_W-1:0] fifo_head;
  logic                                 head_valid;
  port_entry_t                          head;
  logic                                 pop;
  logic           [   FIFO_COUNT_W-1:0] fifo_count;

  // Session table
  session_flags_t                       session_flags      [SESSIONS_PER_PORT];
  logic                                 table_req;
  logic                                 table_write;
  logic           [LOCAL_SESSION_W-1:0] table_addr;
  session_flags_t                       table_wflags;
  logic                                 csr_grant;
  logic                                 csr_ack;
  logic           [     CSR_WAIT_W-1:0] csr_wait;
  logic                                 csr_waiting;
  logic                                 csr_urgent;
  session_flags_t                       csr_flags;
  logic                                 ram_ce;
  logic           [   ENTRY_SLICES-1:0] ram_we;
  logic           [LOCAL_SESSION_W-1:0] ram_addr;
  logic           [SESSION_ENTRY_W-1:0] ram_rdata;

  // Kill handshake
  logic                                 kill_inject;
  logic                                 kill_ack_q;

  // Inputs read only by the bound checker or not used yet
  /* verilator lint_off UNUSEDSIGNAL */
  logic                                 unused;
  /* verilator lint_on UNUSEDSIGNAL */

  // ==========================================================================
  // Port enable
  // ==========================================================================

  assign enable = cfg.port_enable[PORT];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      enable_q <= 1'b0;
    end else if (enable_q != enable) begin
      enable_q <= enable;
    end
  end

  // A rising enable (also the first cycle out of reset with the port enabled)
  // sends the release frontier down the pipeline as a watermark update. The
  // beat slot is free in that cycle because TREADY waits for enable_q.
  assign raise = rst_n && enable && !enable_q;

  // ==========================================================================
  // Accept
  // ==========================================================================

  assign tready = rst_n && enable && enable_q && (fifo_count < FIFO_COUNT_W'(ACCEPT_LIMIT))
      && !(csr_urgent && !csr_grant);
  assign axis.tready = tready;
  assign tvalid = axis.tvalid;
  assign accept = tvalid && tready;
  assign decode_load = accept || raise;
  assign beat = msg_t'(axis.tdata);
  assign beat_heartbeat = beat.msg_type == MSG_HEARTBEAT;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      decode_valid <= 1'b0;
    end else if (decode_valid || decode_load) begin
      decode_valid <= decode_load;
    end
  end

  // Time of day and quantity limit are sampled with the beat. A heartbeat
  // or a raise loads only its timestamp, to keep heartbeat traffic cheap.
  always_ff @(posedge clk) begin
    if (decode_load) begin
      decode_raise     <= raise;
      decode_type      <= beat.msg_type;
      decode_timestamp <= raise ? port.frontier_ts : beat.timestamp;
      decode_tod       <= tod;
    end
  end

  always_ff @(posedge clk) begin
    if (accept && !beat_heartbeat) begin
      decode_body     <= beat;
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
  assign is_heartbeat = (decode_type == MSG_HEARTBEAT) || decode_raise;
  assign type_known = is_add || is_cancel || is_replace || is_mass || is_control;

  // Session flags
  assign own_port = decode_msg.session[SESSION_W-1-:PORT_W] == OWN_PORT;
  assign local_session = decode_msg.session[LOCAL_SESSION_W-1:0];
  assign flags = session_flags[local_session];
  assign target = msg_target(decode_msg);

  assign entry_read = rst_n && decode_valid && !is_heartbeat && own_port && flags.configured;

  always_comb begin
    if (!type_known) begin
      early_reason = RSN_UNKNOWN_TYPE;
    end else if (!own_port) begin
      early_reason = RSN_WRONG_PORT;
    end else if (!flags.configured) begin
      early_reason = RSN_SESSION_UNCONFIGURED;
    end else if (flags.killed) begin
      early_reason = RSN_SESSION_KILLED;
    end else if (!flags.enabled) begin
      early_reason = RSN_SESSION_DISABLED;
    end else begin
      early_reason = RSN_NONE;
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
      || ((decode_msg.action == CTL_KILL_SESSION) && (target[SESSION_W-1-:PORT_W] != OWN_PORT)));

  assign mass_session_bad = is_mass && (decode_msg.scope == SCOPE_SESSION)
      && (target != decode_msg.session);

  // Future limit, carried to 65 bits so it cannot wrap
  assign future_limit = {1'b0, decode_tod} + FUTURE_LIMIT;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      check_valid <= 1'b0;
    end else if (check_valid || decode_valid) begin
      check_valid <= decode_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (decode_valid) begin
      check_message   <= !is_heartbeat;
      check_timestamp <= decode_timestamp;
      check_limit     <= decode_raise ? '1 : future_limit;
    end
  end

  always_ff @(posedge clk) begin
    if (decode_valid && !is_heartbeat) begin
      check_body         <= decode_msg;
      check_early_reason <= early_reason;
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

  always_comb begin
    check_msg           = check_body;
    check_msg.timestamp = check_timestamp;
  end

  // Session entry, or zero for a session this port does not hold
  assign session_entry = session_entry_t'(ram_rdata);
  assign entry_firm = check_entry_read ? session_entry.firm : '0;
  assign entry_priv_control = check_entry_read && session_entry.priv_control;
  assign entry_priv_firm = check_entry_read && session_entry.priv_firm;

  // Both compares run side by side, each split into 32-bit halves
  assign behind = ts_less(check_timestamp, watermark);
  assign ahead = !check_limit[TS_W] && ts_less(check_limit[TS_W-1:0], check_timestamp);
  assign ts_valid = !behind && !ahead;

  assign firm_bad = check_mass_by_firm && (msg_target(check_msg) != entry_firm);
  assign no_privilege = (check_control && !entry_priv_control)
      || (check_mass_by_firm && !entry_priv_firm);

  always_comb begin
    if (check_early_reason != RSN_NONE) begin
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

  assign key_ts = ts_valid ? check_timestamp : watermark;

  always_comb begin
    check_entry             = '0;
    check_entry.key_ts      = key_ts;
    check_entry.priv_firm   = entry_priv_firm;
    check_entry.firm        = entry_firm;
    check_entry.msg         = check_msg;
    check_entry.msg.verdict = verdict;
    check_entry.msg.late    = 1'b0;
  end

  // ==========================================================================
  // Watermarks
  // ==========================================================================

  // Every valid timestamp advances the watermark, accepted or rejected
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

  always_ff @(posedge clk) begin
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
  // Push stage and port FIFO
  // ==========================================================================

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      push_valid <= 1'b0;
    end else if (push_valid || check_valid) begin
      push_valid <= check_valid && check_message;
    end
  end

  always_ff @(posedge clk) begin
    if (check_valid && check_message) begin
      push_entry <= check_entry;
    end
  end

  hsm_fifo_ram #(
      .WIDTH  (PORT_ENTRY_W),
      .DEPTH  (PORT_FIFO_DEPTH),
      .COUNT_W(FIFO_COUNT_W)
  ) u_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (push_valid),
      .in_ready (fifo_in_ready),
      .in_data  (push_entry),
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
  // Status
  // ==========================================================================

  assign idle = !decode_valid && !check_valid && !push_valid && (fifo_count == '0);
  assign port.active = enable || !idle;

  // ==========================================================================
  // Session table window
  // ==========================================================================

  assign table_req = session_table.req;
  assign table_write = session_table.write;
  assign table_addr = session_table.addr;
  assign table_wflags = session_flags_t'(session_table.wdata[SESSION_ENTRY_W+:FLAGS_W]);

  // Traffic has the RAM first. A request takes the first cycle without a
  // message read, and after CSR_WAIT_LIMIT cycles TREADY drops for one cycle
  // to make such a cycle.
  assign csr_grant = rst_n && table_req && !csr_ack && !entry_read;
  assign csr_waiting = table_req && !csr_ack && !csr_grant;
  assign csr_urgent = csr_wait == CSR_WAIT_W'(CSR_WAIT_LIMIT);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      csr_wait <= '0;
    end else if (csr_waiting || (csr_wait != '0)) begin
      csr_wait <= !csr_waiting ? '0 : csr_urgent ? csr_wait : csr_wait + 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      csr_ack <= 1'b0;
    end else if (csr_ack || csr_grant) begin
      csr_ack <= csr_grant;
    end
  end

  always_ff @(posedge clk) begin
    if (csr_grant && !table_write) begin
      csr_flags <= session_flags[table_addr];
    end
  end

  assign session_table.ack   = csr_ack;
  assign session_table.rdata = {csr_flags, ram_rdata};

  // Flags
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int i = 0; i < SESSIONS_PER_PORT; i++) begin
        session_flags[i] <= '0;
      end
    end else if (csr_grant && table_write) begin
      session_flags[table_addr] <= table_wflags;
    end
  end

  // Entry RAM
  assign ram_ce   = entry_read || csr_grant;
  assign ram_we   = (csr_grant && table_write) ? '1 : '0;
  assign ram_addr = csr_grant ? table_addr : local_session;

  hsm_ram_sp #(
      .DEPTH  (SESSIONS_PER_PORT),
      .SLICE_W(ENTRY_SLICE_W),
      .SLICES (ENTRY_SLICES)
  ) u_session_ram (
      .clk  (clk),
      .ce   (ram_ce),
      .we   (ram_we),
      .addr (ram_addr),
      .wdata(session_table.wdata[SESSION_ENTRY_W-1:0]),
      .rdata(ram_rdata)
  );

  // ==========================================================================
  // Kill handshake
  // ==========================================================================

  // The APB kill is not injected by this unit yet, so no request is
  // acknowledged and kill_ack stays low.
  assign kill_inject = 1'b0;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      kill_ack_q <= 1'b0;
    end else if (kill_ack_q || kill_inject) begin
      kill_ack_q <= kill_inject && cfg.kill_req[PORT];
    end
  end

  assign kill_ack = kill_ack_q;

  assign unused   = ^{axis.tlast, cfg.run, cfg.kill_session, fifo_in_ready};

endmodule
