// ============================================================================
// tb_sequencer.sv : sequencer unit testbench with a release-rule model
// ============================================================================

module tb_sequencer;

  import hsm_pkg::*;

  localparam int KEY_W = TS_W + PORT_W;
  localparam int WATCHDOG_CYCLES = 400000;

  typedef logic [KEY_W-1:0] key_t;

  function automatic key_t make_key(int port, logic [TS_W-1:0] ts);
    return {ts, PORT_W'(port) - ts[PORT_W-1:0]};
  endfunction

  // ==========================================================================
  // Release-rule model
  // ==========================================================================

  typedef struct {
    int          port;
    port_entry_t entry;
    bit          late;
  } expect_t;

  class release_model;

    key_t           max_key;
    bit             any_released;
    expect_t        expected     [$];
    logic    [63:0] next_seq;
    int             released;
    int             late_count;
    int             fired;
    int             dropped;
    int             errors;

    // Released messages still in the output register are lost by a reset
    function void reset(logic [63:0] base);
      dropped += expected.size();
      any_released = 0;
      max_key      = '0;
      expected.delete();
      next_seq = base;
    endfunction

    // Called with the port state the sequencer saw in the release cycle
    function void release_head(int port, port_entry_t entry, bit in_window, bit tie_allowed,
                               logic [63:0] tod, logic [12:0] hold, key_t horizon[NUM_PORTS],
                               bit active[NUM_PORTS]);
      key_t    key;
      bit      time_ok;
      expect_t item;
      key     = make_key(port, entry.key_ts);
      time_ok = tod >= entry.key_ts && (tod - entry.key_ts) >= 64'(hold);
      for (int q = 0; q < NUM_PORTS; q++) begin
        if (q != port && active[q] && !(key < horizon[q]) && !time_ok) begin
          $error("port %0d key %0h released early: port %0d horizon %0h", port, key, q, horizon[q]);
          errors++;
        end
      end
      item.port  = port;
      item.entry = entry;
      item.late  = any_released && key < max_key && !entry.injected;
      if (item.late && in_window && !tie_allowed) begin
        $error("port %0d key_ts %0d entered inside the window but is late", port, entry.key_ts);
        errors++;
      end
      if (!any_released || key > max_key) max_key = key;
      any_released = 1;
      released++;
      if (item.late) late_count++;
      expected.push_back(item);
    endfunction

    function void output_fired(seq_msg_t data);
      expect_t item;
      if (expected.size() == 0) begin
        $error("output with nothing released");
        errors++;
        return;
      end
      item = expected.pop_front();
      fired++;
      if (data.port != PORT_W'(item.port) || data.msg.timestamp != item.entry.msg.timestamp ||
          data.msg.client_id != item.entry.msg.client_id || data.injected != item.entry.injected ||
          data.firm != item.entry.firm || data.msg.verdict != item.entry.msg.verdict) begin
        $error("output port %0d client %0h differs from release of port %0d client %0h", data.port,
               data.msg.client_id, item.port, item.entry.msg.client_id);
        errors++;
      end
      if (data.msg.late != item.late) begin
        $error("late flag %0b, model %0b (port %0d key_ts %0d)", data.msg.late, item.late,
               item.port, item.entry.key_ts);
        errors++;
      end
      if (data.seq != next_seq) begin
        $error("sequence %0d, model %0d", data.seq, next_seq);
        errors++;
      end
      next_seq++;
    endfunction

  endclass

  // ==========================================================================
  // Clock, reset and DUT
  // ==========================================================================

  logic          clk = 1'b0;
  logic          rst_n;
  logic   [63:0] tod;
  longint        cycle;

  always #1 clk = ~clk;

  hsm_port_if ports[NUM_PORTS] ();
  hsm_seq_if out ();
  hsm_cfg_if cfg ();
  hsm_stat_if stat ();

  // Mirror, off except in the standby test
  logic                      standby = 1'b0;
  logic                      replay_valid = 1'b0;
  logic         [PORT_W-1:0] replay_port = '0;
  port_entry_t               replay = '0;

  hsm_mirror_if mirror ();
  assign mirror.standby      = standby;
  assign mirror.replay_valid = replay_valid;
  assign mirror.replay_port  = replay_port;
  assign mirror.replay       = replay;

  hsm_sequencer dut (
      .clk  (clk),
      .rst_n(rst_n),
      .tod  (tod),
      .ports(ports),
      .out  (out),
      .mirror(mirror),
      .cfg  (cfg),
      .stat (stat)
  );

  // ==========================================================================
  // Port models
  // ==========================================================================

  typedef enum {
    EV_MESSAGE,
    EV_HEARTBEAT,
    EV_INJECTED,
    EV_DISABLE,
    EV_ENABLE
  } event_kind_e;

  typedef struct {
    longint      at;
    event_kind_e kind;
    logic [63:0] ts;
  } event_t;

  event_t             events         [NUM_PORTS] [$];
  port_entry_t        fifo           [NUM_PORTS] [$];
  bit                 fifo_in_window [NUM_PORTS] [$];
  bit                 fifo_tie       [NUM_PORTS] [$];
  logic        [63:0] watermark      [NUM_PORTS];
  bit                 enabled        [NUM_PORTS];
  bit                 raised         [NUM_PORTS];
  logic        [63:0] raised_ts      [NUM_PORTS];

  logic               drive_valid    [NUM_PORTS];
  port_entry_t        drive_head     [NUM_PORTS];
  logic        [63:0] drive_watermark[NUM_PORTS];
  logic               drive_active   [NUM_PORTS];
  logic               pop_seen       [NUM_PORTS];
  logic        [63:0] frontier_seen;

  for (genvar p = 0; p < NUM_PORTS; p++) begin : g_port
    assign ports[p].head_valid = drive_valid[p];
    assign ports[p].head       = drive_head[p];
    assign ports[p].watermark  = drive_watermark[p];
    assign ports[p].active     = drive_active[p];
    assign pop_seen[p]         = ports[p].pop;
  end
  assign frontier_seen = ports[0].frontier_ts;

  release_model        model = new();

  logic         [12:0] hold;
  bit                  window_changing;
  logic         [63:0] tod_jump;
  int                  tod_step;
  int                  ready_percent;
  int                  client_count;
  int                  pushed;

  logic                journal_ready;
  logic                router_ready;
  assign out.journal_ready = journal_ready;
  assign out.router_ready  = router_ready;

  function automatic port_entry_t make_entry(int port, logic [63:0] ts, bit injected);
    port_entry_t entry;
    entry               = '0;
    entry.msg.msg_type  = injected ? 4'(MSG_CONTROL) : 4'(MSG_ADD);
    entry.msg.session   = SESSION_W'(port * SESSIONS_PER_PORT);
    entry.msg.timestamp = ts;
    entry.msg.client_id = CLIENT_ID_W'(client_count);
    entry.injected      = injected;
    entry.firm          = FIRM_W'(port + 1);
    if (ts < watermark[port]) begin
      entry.key_ts      = watermark[port];
      entry.msg.verdict = REASON_W'(RSN_TS_BEHIND);
    end else begin
      entry.key_ts = ts;
    end
    if (injected) entry.key_ts = watermark[port];
    return entry;
  endfunction

  function automatic void clear_ports();
    for (int p = 0; p < NUM_PORTS; p++) begin
      fifo[p].delete();
      fifo_in_window[p].delete();
      fifo_tie[p].delete();
      watermark[p]       = '0;
      raised[p]          = 0;
      drive_valid[p]     = 1'b0;
      drive_head[p]      = '0;
      drive_watermark[p] = '0;
      drive_active[p]    = enabled[p];
    end
  endfunction

  // One clock edge of every port model and of the release check
  always @(posedge clk) begin
    key_t        horizon   [NUM_PORTS];
    bit          active_now[NUM_PORTS];
    port_entry_t entry;
    cycle++;
    if (!rst_n) begin
      for (int p = 0; p < NUM_PORTS; p++) begin
        if (pop_seen[p]) begin
          $error("pop during reset");
          model.errors++;
        end
      end
    end else begin

      // Releases as seen in this cycle
      for (int p = 0; p < NUM_PORTS; p++) begin
        active_now[p] = drive_active[p];
        horizon[p] = drive_valid[p] ? make_key(p, drive_head[p].key_ts) :
            make_key(p, drive_watermark[p]);
      end
      for (int p = 0; p < NUM_PORTS; p++) begin
        if (pop_seen[p]) begin
          if (!drive_valid[p] || fifo[p].size() == 0) begin
            $error("pop of empty port %0d", p);
            model.errors++;
          end else begin
            model.release_head(p, fifo[p][0], fifo_in_window[p][0], fifo_tie[p][0], tod, hold,
                               horizon, active_now);
            void'(fifo[p].pop_front());
            void'(fifo_in_window[p].pop_front());
            void'(fifo_tie[p].pop_front());
          end
        end
      end

      // Arrivals and settings for the next cycle
      for (int p = 0; p < NUM_PORTS; p++) begin
        while (events[p].size() > 0 && events[p][0].at <= cycle) begin
          event_t ev;
          ev = events[p].pop_front();
          case (ev.kind)
            EV_MESSAGE, EV_INJECTED: begin
              if (enabled[p]) begin
                entry = make_entry(p, ev.ts, ev.kind == EV_INJECTED);
                client_count++;
                pushed++;
                fifo[p].push_back(entry);
                fifo_in_window[p].push_back(!window_changing && tod < entry.key_ts + 64'(hold));
                fifo_tie[p].push_back(raised[p] && entry.key_ts == raised_ts[p]);
                if (entry.key_ts > watermark[p]) watermark[p] = entry.key_ts;
              end
            end
            EV_HEARTBEAT: begin
              if (enabled[p] && ev.ts > watermark[p]) watermark[p] = ev.ts;
            end
            EV_DISABLE: enabled[p] = 0;
            EV_ENABLE: begin
              if (!enabled[p]) begin
                enabled[p] = 1;
                if (frontier_seen > watermark[p]) watermark[p] = frontier_seen;
                raised[p]    = 1;
                raised_ts[p] = watermark[p];
              end
            end
            default: ;
          endcase
        end
        drive_valid[p]     <= fifo[p].size() > 0;
        drive_head[p]      <= fifo[p].size() > 0 ? fifo[p][0] : drive_head[p];
        drive_watermark[p] <= watermark[p];
        drive_active[p]    <= enabled[p] || fifo[p].size() > 0;
      end
    end

    tod <= tod + 64'(tod_step) + tod_jump;
    tod_jump = '0;
    journal_ready <= ($urandom_range(99) < ready_percent);
    router_ready  <= ($urandom_range(99) < ready_percent);
  end

  // Output side
  always @(posedge clk) begin
    if (rst_n && out.fire) model.output_fired(out.data);
    if (!rst_n && out.valid) begin
      $error("output valid during reset");
      model.errors++;
    end
  end

  // Counter strobes
  // A strobe follows its release by one cycle, so the strobe of a release
  // just before a reset shows in the first reset cycle and still counts.
  int   stat_released;
  int   stat_late;
  logic rst_n_q = 1'b0;
  always @(posedge clk) begin
    if (rst_n || rst_n_q) begin
      stat_released += int'(stat.released);
      stat_late += int'(stat.late);
    end
    rst_n_q <= rst_n;
  end

  // ==========================================================================
  // Stimulus helpers
  // ==========================================================================

  function automatic void add_event(int port, longint at, event_kind_e kind, logic [63:0] ts);
    event_t ev;
    int     i;
    ev.at = at;
    ev.kind = kind;
    ev.ts = ts;
    i = events[port].size();
    while (i > 0 && events[port][i-1].at > at) i--;
    events[port].insert(i, ev);
  endfunction

  task automatic run_cycles(int n);
    repeat (n) @(posedge clk);
  endtask

  task automatic apply_reset(int n);
    rst_n <= 1'b0;
    repeat (n) @(posedge clk);
    clear_ports();
    model.reset('0);
    rst_n <= 1'b1;
  endtask

  // Wait until every queued message is out or the limit passes
  task automatic drain(int limit);
    int n;
    n = 0;
    while (n < limit) begin
      bit busy;
      busy = out.valid || model.expected.size() > 0;
      for (int p = 0; p < NUM_PORTS; p++) begin
        if (fifo[p].size() > 0 || events[p].size() > 0) busy = 1;
      end
      if (!busy) break;
      @(posedge clk);
      n++;
    end
  endtask

  // Random traffic: each port sends messages with skew inside the window
  task automatic random_traffic(int messages, int skew, bit heartbeats, int silent_port);
    longint at[NUM_PORTS];
    for (int p = 0; p < NUM_PORTS; p++) at[p] = cycle + 2;
    for (int i = 0; i < messages; i++) begin
      int          p;
      logic [63:0] ts;
      p = $urandom_range(NUM_PORTS - 1);
      if (p == silent_port) continue;
      at[p] += $urandom_range(40, 1);
      ts = tod + 64'((at[p] - cycle) * tod_step) - 64'($urandom_range(skew));
      add_event(p, at[p], EV_MESSAGE, ts);
      if (heartbeats && $urandom_range(3) == 0) begin
        add_event(p, at[p] + 1, EV_HEARTBEAT, ts + 64'($urandom_range(20)));
      end
    end
  endtask

  // ==========================================================================
  // Scenarios
  // ==========================================================================

  string test_name;
  int    failures;

  task automatic check(bit condition, string what);
    if (!condition) begin
      $error("%s", what);
      failures++;
    end
  endtask

  task automatic setup(logic [12:0] window, int ready);
    hold            = window;
    ready_percent   = ready;
    cfg.hold_window = window;
  endtask

  task automatic test_random(logic [12:0] window, int messages, int skew);
    setup(window, 70);
    random_traffic(messages, skew, 1, -1);
    // Heartbeats on every port let horizon releases through
    for (int k = 0; k < 40; k++) begin
      for (int p = 0; p < NUM_PORTS; p++) begin
        add_event(p, cycle + 50 + k * 100, EV_HEARTBEAT,
                  tod + 64'((50 + k * 100) * tod_step) - 64'(skew));
      end
    end
    drain(200000);
  endtask

  task automatic test_ties();
    setup(13'd8191, 100);
    for (int k = 0; k < 20; k++) begin
      for (int p = 0; p < NUM_PORTS; p++) begin
        add_event(p, cycle + 2 + k * 3, EV_MESSAGE, 64'(1000 + k));
      end
    end
    drain(60000);
    check(model.late_count == 0, "ties: a message was late");
  endtask

  // Two messages from beyond the window after a later one was released
  task automatic test_late_pair();
    setup(13'd100, 100);
    for (int p = 2; p < NUM_PORTS; p++) add_event(p, cycle + 1, EV_DISABLE, 0);
    add_event(0, cycle + 2, EV_MESSAGE, tod + 64'(50));
    run_cycles(400);
    add_event(1, cycle + 1, EV_MESSAGE, 64'(10));
    add_event(1, cycle + 2, EV_MESSAGE, 64'(20));
    drain(20000);
    check(model.late_count == 2, $sformatf("late pair: %0d late, 2 expected", model.late_count));
  endtask

  // Standby: heads wait, records take numbers and raise the frontier, and
  // the waiting heads below the largest record key leave late afterwards
  task automatic test_standby();
    logic [63:0] record_ts;
    logic [63:0] first_seq;
    int          records;
    setup(13'd100, 100);
    for (int p = 2; p < NUM_PORTS; p++) add_event(p, cycle + 1, EV_DISABLE, 0);
    run_cycles(4);
    standby <= 1'b1;
    run_cycles(2);
    for (int k = 0; k < 4; k++) begin
      add_event(k % 2, cycle + 2 + k, EV_MESSAGE, tod - 64'(600 - k));
    end
    run_cycles(100);
    check(model.released == 0, "standby: a head was released");
    first_seq = cfg.next_seq;
    record_ts = tod + 64'(3000);
    records   = 9;
    for (int k = 0; k < records; k++) begin
      @(posedge clk);
      replay_valid  <= 1'b1;
      replay_port   <= PORT_W'(5 + k % 3);
      replay        <= make_entry(5, record_ts - 64'(2 * (records - 1 - k)), 0);
      replay.key_ts <= record_ts - 64'(2 * (records - 1 - k));
      model.next_seq++;
      @(posedge clk);
      replay_valid <= 1'b0;
    end
    // The last record has the largest key
    if (!model.any_released || make_key(5 + (records - 1) % 3, record_ts) > model.max_key) begin
      model.max_key = make_key(5 + (records - 1) % 3, record_ts);
    end
    model.any_released = 1;
    run_cycles(4);
    check(cfg.next_seq == first_seq + 64'(records), "standby: records did not take numbers");
    check(frontier_seen == record_ts, "standby: frontier not at the largest record key");
    check(model.released == 0, "standby: a head was released during records");
    standby <= 1'b0;
    drain(20000);
    check(model.late_count == 4, $sformatf("standby: %0d late, 4 expected", model.late_count));
  endtask

  // One port falls silent while the time of day jumps past 2^31 and 2^32 ns
  task automatic test_time_jumps();
    setup(13'd8191, 60);
    random_traffic(300, 2000, 1, 3);
    run_cycles(300);
    tod_jump = 64'h0000_0000_8000_1000;
    run_cycles(2);
    random_traffic(300, 2000, 1, 3);
    ready_percent = 0;
    run_cycles(200);
    tod_jump = 64'h0000_0001_0000_2000;
    run_cycles(50);
    ready_percent = 70;
    add_event(3, cycle + 5, EV_MESSAGE, tod + 64'(200));
    drain(200000);
  endtask

  // Ports disabled and re-enabled under traffic
  task automatic test_reenable();
    setup(13'd2000, 80);
    random_traffic(600, 1500, 1, -1);
    for (int k = 0; k < 12; k++) begin
      int p;
      p = $urandom_range(NUM_PORTS - 1);
      add_event(p, cycle + 100 + k * 150, EV_DISABLE, 0);
      add_event(p, cycle + 160 + k * 150, EV_ENABLE, 0);
    end
    drain(200000);
  endtask

  // Time release delay in the normal range, and where the upper half of the
  // time of day leaves zero with the window borrow set. The limit is then
  // held invalid for one cycle, so the release comes exactly one cycle
  // later. Port 1 is active and silent, so only the time rule releases.
  task automatic test_tod_wrap();
    logic [63:0] due_tod[2] = '{64'h0000_0000_4000_0000, 64'h0000_0001_0000_0000};
    int          delay  [2];
    setup(13'd100, 100);
    for (int p = 1; p < NUM_PORTS; p++) add_event(p, cycle + 1, EV_DISABLE, 0);
    run_cycles(5);
    add_event(1, cycle + 1, EV_ENABLE, 0);
    run_cycles(10);
    for (int round = 0; round < 2; round++) begin
      int due;
      int popped;
      int n;

      // The time of day reaches due_tod exactly, 40 cycles from here
      @(negedge clk);
      tod_jump = due_tod[round] - 64'(40 * tod_step) - tod - 64'(tod_step);
      add_event(0, cycle + 1, EV_MESSAGE, due_tod[round] - 64'(hold));

      due    = -1;
      popped = -1;
      n      = 0;
      while (popped < 0 && n < 100) begin
        @(negedge clk);
        if (due < 0 && tod >= due_tod[round]) due = n;
        if (pop_seen[0]) popped = n;
        n++;
      end
      delay[round] = popped - due;
      $display("tod wrap, round %0d: time of day %0h at due, popped %0d cycles after due", round,
               due_tod[round], delay[round]);
      check(due >= 0 && popped >= 0, "tod wrap: head not due or not popped");
      drain(1000);
    end
    check(delay[0] <= 4, "tod wrap: time release too slow");
    check(delay[1] == delay[0] + 1,
          $sformatf("tod wrap: %0d cycles at the upper-half step, %0d expected", delay[1],
                    delay[0] + 1));
  endtask

  // A new window every cycle under random traffic. The limit takes a window
  // three stages after it is set, so the release check allows the smallest
  // window of the last four cycles. Messages are not checked against the
  // window they entered in, because a later, smaller window may release a
  // larger key before them.
  task automatic test_hold_changes();
    logic [12:0] recent[4];
    setup(13'd4000, 70);
    window_changing = 1;
    for (int k = 0; k < 4; k++) recent[k] = hold;
    random_traffic(3000, 6000, 1, -1);
    for (int k = 0; k < 40; k++) begin
      for (int p = 0; p < NUM_PORTS; p++) begin
        add_event(p, cycle + 50 + k * 100, EV_HEARTBEAT,
                  tod + 64'((50 + k * 100) * tod_step) - 64'(6000));
      end
    end
    fork
      drain(200000);
      while (1) begin
        @(negedge clk);
        for (int k = 3; k > 0; k--) recent[k] = recent[k-1];
        recent[0] = 13'($urandom_range(8191));
        cfg.hold_window = recent[0];
        hold = recent[0];
        for (int k = 1; k < 4; k++) if (recent[k] < hold) hold = recent[k];
      end
    join_any
    disable fork;
  endtask

  // All ports full, window 8191, horizon releases only
  task automatic test_rate();
    int start_count;
    int measured;
    setup(13'd8191, 100);
    for (int p = 0; p < NUM_PORTS; p++) begin
      for (int k = 0; k < 64; k++) begin
        add_event(p, cycle + 1, EV_MESSAGE, tod + 64'(100 + k * 16 + $urandom_range(15)));
      end
    end
    run_cycles(60);
    start_count = model.released;
    run_cycles(400);
    measured = model.released - start_count;
    $display("rate: %0d releases in 400 cycles", measured);
    check(measured >= 199, $sformatf("rate: %0d releases in 400 cycles, 200 expected", measured));
    for (int p = 0; p < NUM_PORTS; p++) add_event(p, cycle + 1, EV_HEARTBEAT, tod + 64'(5000));
    drain(200000);
  endtask

  // Latency from a head becoming due to its release, unloaded
  task automatic test_latency();
    longint due_cycle;
    longint release_cycle;
    int     start_count;
    setup(13'd40, 100);
    for (int p = 1; p < NUM_PORTS; p++) add_event(p, cycle + 1, EV_DISABLE, 0);
    run_cycles(10);
    start_count = model.released;
    due_cycle   = cycle + 1;
    add_event(0, due_cycle, EV_MESSAGE, tod);
    while (model.released == start_count) @(posedge clk);
    release_cycle = cycle;
    $display("latency: horizon release in cycle %0d after the head is visible",
             release_cycle - 1 - due_cycle);
    // Second port active and silent: the time rule releases
    add_event(1, cycle + 1, EV_ENABLE, 0);
    run_cycles(10);
    start_count = model.released;
    add_event(0, cycle + 1, EV_MESSAGE, tod + 64'(4));
    due_cycle = cycle + 1 + (40 + 4) / tod_step;
    while (model.released == start_count) @(posedge clk);
    $display("latency: time release in cycle %0d after the head is due", cycle - 1 - due_cycle);
    check(cycle - 1 - due_cycle <= 4, "latency: time release too slow");
    drain(10000);
  endtask

  // A head that arrives at an empty active port waits until the horizon
  // minimum has dropped that port's own watermark leaf, at most 4 cycles
  // more than the 1 of an unconstrained head. With the other ports disabled
  // after reset the minimum holds no leaf and the pop comes after 1 cycle.
  // With them active and silent far ahead it holds the port's own leaf and
  // the pop comes after exactly 5.
  task automatic test_empty_arrival();
    int expected[2] = '{1, 5};
    int visible;
    int popped;
    int n;
    setup(13'd8191, 100);
    for (int round = 0; round < 2; round++) begin
      for (int p = 1; p < NUM_PORTS; p++) begin
        if (round == 0) add_event(p, cycle + 1, EV_DISABLE, 0);
        else begin
          add_event(p, cycle + 1, EV_ENABLE, 0);
          add_event(p, cycle + 2, EV_HEARTBEAT, tod + 64'(100000));
        end
      end
      run_cycles(30);
      add_event(0, cycle + 1, EV_MESSAGE, tod + 64'(10));
      visible = -1;
      popped  = -1;
      n       = 0;
      while (popped < 0 && n < 100) begin
        @(negedge clk);
        if (visible < 0 && drive_valid[0]) visible = n;
        if (pop_seen[0]) popped = n;
        n++;
      end
      $display("empty arrival, round %0d: popped %0d cycles after the head is visible", round,
               popped - visible);
      check(visible >= 0 && popped >= 0, "empty arrival: head not seen or not popped");
      check(popped - visible == expected[round],
            $sformatf("empty arrival: popped after %0d cycles, %0d expected", popped - visible,
                      expected[round]));
      drain(1000);
    end
  endtask

  // Reset under traffic, then a head in the first cycle after reset
  task automatic test_reset();
    setup(13'd500, 70);
    random_traffic(400, 400, 1, -1);
    run_cycles(700);
    for (int p = 0; p < NUM_PORTS; p++) events[p].delete();
    apply_reset(3);
    add_event(1, cycle, EV_MESSAGE, tod + 64'(30));
    add_event(0, cycle + 6, EV_MESSAGE, tod + 64'(20));
    drain(20000);
    check(model.late_count == 0, "reset: a message was late");
    random_traffic(200, 400, 1, -1);
    drain(100000);
  endtask

  // Counterexamples of the release model, as directed cases. The window is
  // 8191 ns, so each must drain on horizon releases within 300 cycles.

  // Empty port missing from the sampled minimum after reset
  task automatic test_cex_empty_after_reset();
    setup(13'd8191, 100);
    apply_reset(2);
    add_event(1, cycle, EV_MESSAGE, tod);
    add_event(0, cycle + 3, EV_MESSAGE, tod);
    for (int p = 0; p < NUM_PORTS; p++) add_event(p, cycle + 40, EV_HEARTBEAT, tod + 64'(1000));
    drain(300);
    check(model.late_count == 0, "empty after reset: a message was late");
  endtask

  // Release in the cycle after a pop, while the matrix is stale
  task automatic test_cex_after_pop();
    setup(13'd8191, 100);
    add_event(0, cycle + 1, EV_MESSAGE, tod + 64'(10));
    add_event(0, cycle + 1, EV_MESSAGE, tod + 64'(11));
    add_event(0, cycle + 1, EV_MESSAGE, tod + 64'(30));
    add_event(1, cycle + 1, EV_MESSAGE, tod + 64'(12));
    add_event(1, cycle + 1, EV_MESSAGE, tod + 64'(20));
    for (int p = 0; p < NUM_PORTS; p++) add_event(p, cycle + 10, EV_HEARTBEAT, tod + 64'(100));
    drain(300);
    check(model.late_count == 0, "after pop: a message was late");
  endtask

  // Port emptied after the minimum was sampled
  task automatic test_cex_emptied();
    setup(13'd8191, 100);
    for (int p = 2; p < NUM_PORTS; p++) add_event(p, cycle + 1, EV_DISABLE, 0);
    add_event(0, cycle + 3, EV_MESSAGE, tod + 64'(10));
    add_event(1, cycle + 3, EV_MESSAGE, tod + 64'(20));
    add_event(0, cycle + 12, EV_MESSAGE, tod + 64'(15));
    add_event(0, cycle + 30, EV_HEARTBEAT, tod + 64'(100));
    add_event(1, cycle + 30, EV_HEARTBEAT, tod + 64'(100));
    drain(300);
    check(model.late_count == 0, "emptied: a message was late");
    for (int p = 2; p < NUM_PORTS; p++) add_event(p, cycle + 1, EV_ENABLE, 0);
    run_cycles(5);
  endtask

  // Re-enable in the cycle a horizon release would go
  task automatic test_cex_reenable();
    setup(13'd8191, 100);
    for (int offset = 0; offset < 12; offset++) begin
      for (int p = 1; p < NUM_PORTS; p++) add_event(p, cycle + 1, EV_DISABLE, 0);
      run_cycles(3);
      add_event(0, cycle + 1, EV_MESSAGE, tod + 64'(50));
      add_event(1, cycle + 1 + offset, EV_ENABLE, 0);
      add_event(1, cycle + 3 + offset, EV_MESSAGE, 64'(1));
      for (int p = 0; p < 2; p++) add_event(p, cycle + 40, EV_HEARTBEAT, tod + 64'(500));
      drain(300);
      for (int p = 1; p < NUM_PORTS; p++) add_event(p, cycle + 1, EV_ENABLE, 0);
      run_cycles(3);
    end
  endtask

  // ==========================================================================
  // Main
  // ==========================================================================

  initial begin
    longint watchdog_start;
    logic [63:0] base;
    failures      = 0;
    cycle         = 0;
    client_count  = 0;
    pushed        = 0;
    tod           = 64'd1_000_000;
    tod_jump      = '0;
    tod_step      = 2;
    ready_percent = 100;
    hold          = '0;
    stat_released = 0;
    stat_late     = 0;
    for (int p = 0; p < NUM_PORTS; p++) enabled[p] = 1;
    clear_ports();
    if (!$value$plusargs("TEST=%s", test_name)) test_name = "random";

    base              = 64'h0000_0001_FFFF_FFF0;
    cfg.run           = 1'b0;
    cfg.port_enable   = '1;
    cfg.hold_window   = '0;
    cfg.seq_base      = base;
    cfg.seq_base_load = 1'b0;
    journal_ready     = 1'b1;
    router_ready      = 1'b1;
    rst_n             = 1'b0;
    model.reset(base);
    repeat (4) @(posedge clk);
    rst_n <= 1'b1;
    @(posedge clk);
    cfg.seq_base_load <= 1'b1;
    @(posedge clk);
    cfg.seq_base_load <= 1'b0;
    cfg.run           <= 1'b1;
    @(posedge clk);

    case (test_name)
      "random":                test_random(13'd8191, 3000, 6000);
      "window0":               test_random(13'd0, 3000, 50);
      "hb_stop": begin
        setup(13'd1000, 80);
        random_traffic(1500, 800, 1, -1);
        for (int p = 1; p < NUM_PORTS; p++) begin
          for (int k = 0; k < 40; k++)
          add_event(p, cycle + 50 + k * 100, EV_HEARTBEAT, tod + 64'((50 + k * 100) * tod_step));
        end
        drain(200000);
      end
      "ties":                  test_ties();
      "late_pair":             test_late_pair();
      "time_jumps":            test_time_jumps();
      "reenable":              test_reenable();
      "rate":                  test_rate();
      "latency":               test_latency();
      "empty_arrival":         test_empty_arrival();
      "reset":                 test_reset();
      "cex_empty_after_reset": test_cex_empty_after_reset();
      "cex_after_pop":         test_cex_after_pop();
      "cex_emptied":           test_cex_emptied();
      "cex_reenable":          test_cex_reenable();
      "hold_changes":          test_hold_changes();
      "tod_wrap":              test_tod_wrap();
      "standby":               test_standby();
      default: begin
        $error("unknown test %s", test_name);
        failures++;
      end
    endcase

    run_cycles(5);
    for (int p = 0; p < NUM_PORTS; p++) begin
      check(fifo[p].size() == 0, $sformatf("port %0d not drained", p));
    end
    check(model.expected.size() == 0 && !out.valid, "output not drained");
    check(model.fired + model.dropped == model.released, "released and sent differ");
    check(stat_released == model.released, "released counter differs");
    check(stat_late == model.late_count, "late counter differs");
    check(model.released > 0, "nothing released");
    $display("%s: %0d released, %0d late, %0d pushed", test_name, model.released, model.late_count,
             pushed);
    if (failures == 0 && model.errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED");
    $finish;
  end

  initial begin
    #(2 * WATCHDOG_CYCLES);
    $error("watchdog: no finish after %0d cycles", WATCHDOG_CYCLES);
    $display("TEST FAILED");
    $finish;
  end

endmodule
