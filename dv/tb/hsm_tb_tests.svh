// ============================================================================
// hsm_tb_tests.svh : top-level tests of the matching engine
// ============================================================================

class hsm_tb_tests;
  localparam int RATE_SETTLE_CYCLES = 1000;
  localparam int RATE_WINDOW_CYCLES = 6000;

  hsm_tb_env env;
  hsm_tb_traffic traffic;
  bit [63:0] seed;
  int failures;
  int ingress_cycles = 0;
  string record_ram = "u_lane.u_store.g_banks";
  string level_ram = "u_lane.u_ladder.g_banks";
  string free_ram = "u_lane.u_store.u_free";

  function new(hsm_tb_env env, bit [63:0] seed);
    this.env = env;
    this.seed = seed;
    traffic = new(env, seed, seed ^ 64'hA5A5);
    void'($value$plusargs("INGRESS_CYCLES=%d", ingress_cycles));
    void'($value$plusargs("RECORD_RAM=%s", record_ram));
    void'($value$plusargs("LEVEL_RAM=%s", level_ram));
    void'($value$plusargs("FREE_RAM=%s", free_ram));
  endfunction

  function void expect_true(bit condition, string what);
    if (!condition) begin
      $error("check failed: %s", what);
      failures++;
    end
  endfunction

  function longint now_ns();
    return longint'(env.sys.monitor_cb.tod);
  endfunction

  // Common start: reset, tables, registers, stream clock a little ahead
  task begin_test(int window, int sessions_per_port = 8, int instruments = 64, bit tables = 1);
    env.config_.hold_window = window;
    if (tables) env.standard_tables(sessions_per_port, instruments);
    traffic.sessions_per_port = sessions_per_port;
    traffic.instruments = instruments;
    env.reset_engine();
    env.configure();
    traffic.restart(now_ns() + 300, seed, seed ^ 64'hA5A5);
  endtask

  task finish_check(string name, int quiet_cycles = 400);
    env.drain(quiet_cycles);
    failures += env.check_all();
    env.summary(name);
  endtask

  // Wait until the driver queues are empty
  task wait_sent(longint limit = 2_000_000);
    longint start = env.sys.monitor_cb.cycle;
    while (!env.ports_empty() && env.sys.monitor_cb.cycle - start < limit) @(env.sys.monitor_cb);
  endtask

  // --------------------------------------------------------------------------
  // Directed message types
  // --------------------------------------------------------------------------
  task smoke_types();
    int a, b, c, d;
    logic [25:0] id;
    int seen[8];
    int md_seen[8];
    begin_test(60);
    a = 0 * 256 + 2;
    b = 1 * 256 + 3;
    c = 2 * 256 + 4;
    d = 3 * 256 + 1;
    traffic.gap_max_ns = 20;

    // Adds, fills, IOC, FOK, market, iceberg
    traffic.send(traffic.add(a, 0, 0, traffic.base(0) + 100, 50), 0);
    traffic.send(traffic.add(b, 0, 1, traffic.base(0) + 110, 30), 1);
    traffic.send(traffic.add(b, 0, 1, traffic.base(0) + 100, 20), 1);
    traffic.send(traffic.add(c, 0, 0, traffic.base(0) + 110, 50, TIF_IOC), 2);
    traffic.send(traffic.add(c, 0, 0, traffic.base(0) + 120, 100, TIF_FOK), 2);
    traffic.send(traffic.add(b, 0, 1, traffic.base(0) + 105, 100, TIF_REST, 0, 0, 0, 10), 1);
    traffic.send(traffic.add(c, 0, 0, traffic.base(0) + 105, 100, TIF_FOK), 2);
    traffic.send(traffic.add(a, 0, 1, 0, 10, TIF_IOC, 1), 0);
    traffic.send(traffic.add(a, 1, 0, traffic.base(1) + 90, 5, TIF_REST, 1), 0);

    // Cancel and replace
    traffic.send(traffic.add(a, 1, 0, traffic.base(1) + 80, 40), 0);
    id = traffic.last_order_id();
    traffic.send(traffic.add(d, 1, 0, traffic.base(1) + 80, 40), 3);
    traffic.send(traffic.replace(a, id, 1, traffic.base(1) + 80, 25), 0);
    traffic.send(traffic.replace(a, id, 1, traffic.base(1) + 85, 25), 0);
    traffic.send(traffic.add(b, 1, 1, traffic.base(1) + 95, 10), 1);
    traffic.send(traffic.replace(a, id, 1, traffic.base(1) + 95, 30), 0);
    traffic.send(traffic.cancel(a, id), 0);
    traffic.send(traffic.cancel(a, id), 0);
    traffic.send(traffic.add(a, 2, 1, traffic.base(2) + 150, 7), 0);
    id = traffic.last_order_id();
    traffic.send(traffic.replace(a, id, 2, traffic.base(2) + 150, 0), 0);

    // Mass cancels, heartbeat, control
    traffic.send(traffic.add(a, 3, 0, traffic.base(3) + 60, 11), 0);
    traffic.send(traffic.add(a, 4, 1, traffic.base(4) + 160, 12), 0);
    traffic.send(traffic.mass_cancel(a, 0, a), 0);
    traffic.send(traffic.add(1, 3, 0, traffic.base(3) + 61, 13), 0);
    traffic.send(traffic.add(a + 3, 3, 0, traffic.base(3) + 62, 14), 0);
    traffic.send(traffic.mass_cancel(1, 1, env.config_.sess_firm[1]), 0);
    traffic.send(traffic.heartbeat(b), 1);
    traffic.send(traffic.control(0, ACTION_REFERENCE, 5, 0, 0, traffic.base(5) + 140), 0);
    traffic.send(traffic.control(0, ACTION_PHASE, 6, 0, PHASE_HALTED), 0);
    traffic.send(traffic.add(a, 6, 0, traffic.base(6) + 140, 9), 0);
    traffic.send(traffic.control(0, ACTION_PHASE, 7, 0, PHASE_CLOSED), 0);
    traffic.send(traffic.control(256, ACTION_PHASE, 8, 0, PHASE_PREOPEN), 1);
    traffic.send(traffic.add(b, 8, 0, traffic.base(8) + 140, 9), 1);
    traffic.send(traffic.add(b, 8, 1, traffic.base(8) + 130, 9), 1);
    traffic.send(traffic.add(b, 0, 1, traffic.base(0) + 125, 9, TIF_REST, 0, 1), 1);
    wait_sent();
    finish_check("smoke_types");

    foreach (env.book.reports[i]) seen[env.book.reports[i].kind]++;
    foreach (env.book.updates[i]) md_seen[env.book.updates[i].kind]++;
    for (int k = RPT_ACK; k <= RPT_MASS_ACK; k++) expect_true(seen[k] > 0, $sformatf("report type %0d exercised", k));
    expect_true(md_seen[MD_LEVEL] > 0 && md_seen[MD_TRADE] > 0 && md_seen[MD_PHASE] > 0 && md_seen[MD_REFERENCE] > 0,
                "market-data types exercised");
  endtask

  // --------------------------------------------------------------------------
  // Directed reject reasons
  // --------------------------------------------------------------------------
  task smoke_rejects();
    int a;
    logic [25:0] id;
    msg_t msg;
    int wanted[$] = '{1, 2, 3, 4, 5, 6, 7, 9, 10, 11, 12, 13, 14, 16, 17, 18, 20};
    env.config_.max_quantity = 1000;
    env.standard_tables();
    env.config_.add_session(4 * 256 + 7, 2, 0, 0, 0);
    env.config_.add_session(4 * 256 + 6, 2, 0, 0, 1);
    env.config_.sess_killed[4 * 256 + 6] = 1;
    env.config_.instr_configured[63] = 0;
    env.config_.add_instrument(70, 0, 63, 5000, 5128, PHASE_CLOSED);
    env.config_.add_instrument(71, 1, 0, 6000, 6128, PHASE_OPEN);
    a = 4 * 256 + 2;
    begin_test(60, 8, 64, 0);
    traffic.gap_max_ns = 20;

    traffic.send(traffic.blank(a, 9), 4);
    traffic.send(traffic.add(5 * 256 + 2, 0, 0, traffic.base(0) + 100, 5), 4);
    traffic.send(traffic.add(4 * 256 + 100, 0, 0, traffic.base(0) + 100, 5), 4);
    traffic.send(traffic.add(4 * 256 + 7, 0, 0, traffic.base(0) + 100, 5), 4);
    traffic.send(traffic.add(4 * 256 + 6, 0, 0, traffic.base(0) + 100, 5), 4);
    traffic.send(traffic.control(a, ACTION_REFERENCE, 0, 0, 0, traffic.base(0) + 100), 4);
    traffic.send(traffic.add(a, 0, 0, traffic.base(0) + 100, 5, TIF_IOC, 0, 0, 0, 2), 4);
    traffic.send(traffic.add(a, 0, 0, traffic.base(0) + 100, 0), 4);
    traffic.send(traffic.add(a, 0, 0, traffic.base(0) + 100, 5, TIF_INVALID), 4);
    traffic.send(traffic.add(a, 0, 0, traffic.base(0) + 100, 5, TIF_REST, 1, 1), 4);
    traffic.send(traffic.control(4 * 256, ACTION_KILL, 0, 0, 0, 5 * 256 + 1), 4);
    traffic.send(traffic.control(4 * 256, ACTION_INVALID, 0), 4);
    traffic.send(traffic.control(4 * 256, ACTION_REFERENCE, 0, 1, 0, traffic.base(0) + 100), 4);
    traffic.send(traffic.mass_cancel(a, 0, a + 1), 4);
    traffic.send(traffic.mass_cancel(a, 1, env.config_.sess_firm[a]), 4);

    // Timestamp behind, then far ahead
    msg = traffic.add(a, 0, 0, traffic.base(0) + 100, 5);
    msg.timestamp = 64'(traffic.clock_ns - 10);
    traffic.send(msg, 4, 0, 1);
    msg = traffic.add(a, 0, 0, traffic.base(0) + 100, 5);
    msg.timestamp = 64'(traffic.clock_ns + (longint'(1) << 31));
    traffic.send(msg, 4, 0, 1, traffic.clock_ns);

    traffic.send(traffic.add(a, 0, 0, traffic.base(0) + 100, 2000), 4);
    traffic.send(traffic.add(a, 900, 0, 100, 5), 4);
    traffic.send(traffic.add(a, 0, 0, traffic.base(0) + 256, 5), 4);
    traffic.send(traffic.add(a, 0, 0, traffic.base(0) - 1, 5), 4);
    traffic.send(traffic.add(a, 70, 0, 5100, 5), 4);
    traffic.send(traffic.add(a, 71, 0, 6100, 5), 4);
    traffic.send(traffic.add(a, 0, 0, traffic.base(0) + 100, 5), 4);
    id = traffic.last_order_id();
    traffic.send(traffic.replace(a, id, 1, traffic.base(1) + 100, 5), 4);
    traffic.send(traffic.cancel(a, id ^ 26'h1), 4);
    traffic.send(traffic.cancel(4 * 256 + 3, id), 4);
    traffic.send(traffic.add(a, 0, 1, traffic.base(0) + 100, 5, TIF_REST, 0, 1), 4);
    traffic.send(traffic.add(a, 0, 1, traffic.base(0) + 90, 5, TIF_REST, 0, 1), 4);
    wait_sent();
    finish_check("smoke_rejects");

    foreach (wanted[i])
      expect_true(env.book.reject_count[wanted[i]] > 0, $sformatf("reject reason %0d exercised", wanted[i]));
  endtask

  // --------------------------------------------------------------------------
  // Random continuous matching
  // --------------------------------------------------------------------------
  task random_matching();
    int messages = 2000;
    int ready = 80;
    void'($value$plusargs("MESSAGES=%d", messages));
    void'($value$plusargs("READY=%d", ready));
    begin_test(300);
    traffic.skew_max_ns = 150;
    env.report_monitor.ready_percent = ready;
    env.md_monitor.ready_percent = ready;
    env.dram.aw_ready_percent = 80;
    env.dram.w_ready_percent = 85;
    env.dram.b_delay_max = 30;
    for (int i = 0; i < messages; i++) begin
      traffic.random_message();
      if (i % 64 == 63) traffic.heartbeats_all();
      if (i % 256 == 255) wait_sent();
    end
    traffic.heartbeats_all();
    wait_sent();
    finish_check("random_matching");
    expect_true(env.book.fill_count > messages / 50, "fills present");
  endtask

  // --------------------------------------------------------------------------
  // Fair sequencing
  // --------------------------------------------------------------------------
  task fair_sequencing();
    int late_seen = 0;
    int late_forced = 0;
    msg_t msg;
    begin_test(1000);
    traffic.skew_max_ns = 800;
    traffic.gap_max_ns = 16;

    // Phase 1: skew inside the window and a few beyond it
    traffic.beyond_percent = 2;
    traffic.beyond_extra_ns = 300;
    for (int i = 0; i < 1200; i++) begin
      traffic.random_message();
      if (i % 32 == 31) traffic.heartbeats_all(traffic.timing.range(0, 600));
    end

    // Two beyond-window arrivals in a row
    traffic.beyond_percent = 0;
    msg = traffic.add(3 * 256 + 1, 0, 0, traffic.base(0) + 90, 3);
    traffic.send(msg, 3, 1000 + 600);
    msg = traffic.add(4 * 256 + 1, 0, 0, traffic.base(0) + 90, 3);
    traffic.send(msg, 4, 1000 + 580);
    for (int i = 0; i < 400; i++) begin
      traffic.random_message();
      if (i % 32 == 31) traffic.heartbeats_all(traffic.timing.range(0, 600));
    end
    traffic.heartbeats_all();
    wait_sent();
    env.drain();

    // Phase 2: the time core jumps past 2^31 ns while port 9 stays silent
    env.sys.tod_offset += longint'(3) << 30;
    env.wait_cycles(4);
    traffic.clock_ns = now_ns() + 300;
    for (int i = 0; i < 600; i++) traffic.random_message();
    env.ports[9].pending.delete();
    wait_sent();
    finish_check("fair_sequencing");

    foreach (env.released_late[i]) late_seen += env.released_late[i];
    foreach (env.sequencer.queued[i]) late_forced += env.sequencer.queued[i].must_be_late;
    $display("fair_sequencing: %0d late, %0d of them forced", late_seen, late_forced);
    expect_true(late_forced >= 2, "beyond-window arrivals present");
  endtask

  // --------------------------------------------------------------------------
  // Replay under different backpressure, DRAM delays and jitter
  // --------------------------------------------------------------------------
  task run_stream(int messages, int ready, int aw_ready, int b_delay, bit [63:0] timing_seed,
                  longint start_tod, ref logic [255:0] reports[$], ref logic [255:0] updates[$],
                  ref logic [255:0] records[$]);
    env.sys.tod_offset = start_tod - ((env.sys.cycle + 1) * 5) / 3;
    env.reset_engine();
    env.report_monitor.ready_percent = ready;
    env.md_monitor.ready_percent = ready;
    env.dram.aw_ready_percent = aw_ready;
    env.dram.w_ready_percent = aw_ready;
    env.dram.b_delay_max = b_delay;
    env.configure();

    // The stream starts at a fixed time, so both runs send equal timestamps
    // however long the configuration took
    traffic.restart(start_tod + 20000, seed, timing_seed);
    traffic.skew_max_ns = 250;
    for (int i = 0; i < messages; i++) begin
      traffic.random_message();
      if (i % 64 == 63) traffic.heartbeats_all(traffic.timing.range(0, 200));
      if (i % 256 == 255) wait_sent();
    end
    traffic.heartbeats_all();
    wait_sent();
    finish_check("replay run");
    reports = env.report_monitor.beats;
    updates = env.md_monitor.beats;
    env.journal.stream(records);
  endtask

  task replay();
    logic [255:0] reports[2][$];
    logic [255:0] updates[2][$];
    logic [255:0] records[2][$];
    int messages = 1500;
    longint start_tod;
    void'($value$plusargs("MESSAGES=%d", messages));
    env.config_.hold_window = 400;
    env.standard_tables();
    start_tod = now_ns() + 1000;
    run_stream(messages, 100, 100, 0, seed ^ 1, start_tod, reports[0], updates[0], records[0]);
    run_stream(messages, 55, 60, 40, seed ^ 2, start_tod, reports[1], updates[1], records[1]);
    expect_true(reports[0].size() > 0 && reports[0] == reports[1],
                $sformatf("report streams identical (%0d, %0d beats)", reports[0].size(), reports[1].size()));
    expect_true(updates[0].size() > 0 && updates[0] == updates[1],
                $sformatf("market-data streams identical (%0d, %0d beats)", updates[0].size(), updates[1].size()));
    expect_true(records[0].size() > 0 && records[0] == records[1],
                $sformatf("journal streams identical (%0d, %0d records)", records[0].size(), records[1].size()));
  endtask

  // --------------------------------------------------------------------------
  // Reset in mid-traffic, then an access on every port in the first cycle
  // --------------------------------------------------------------------------
  task reset_traffic();
    logic [31:0] value;
    bit slverr;
    begin_test(200);
    traffic.skew_max_ns = 100;
    for (int i = 0; i < 600; i++) traffic.random_message();
    env.wait_cycles(700);

    // Reset while ports, lanes, outputs and journal are busy
    env.report_monitor.ready_percent = 50;
    for (int i = 0; i < 2000 && env.dram.outstanding == 0; i++) @(env.sys.monitor_cb);
    expect_true(env.dram.outstanding != 0 && !env.ports_empty(), "reset with a journal burst and port traffic in flight");
    env.sys.drive_cb.rst_n <= 1'b0;
    repeat (12) begin
      @(env.sys.monitor_cb);
      check_quiet_in_reset();
    end
    foreach (env.ports[p]) env.ports[p].flush();
    env.dram.reset();
    env.clear_state();

    // First cycle after reset: every port sees a transfer request
    foreach (env.ports[p]) begin
      msg_t msg = traffic.add(p * 256 + 200, 0, 0, 0, 1);
      msg.timestamp = 64'(now_ns());
      env.ports[p].schedule(msg, 0);
    end
    env.report_monitor.ready_percent = 100;
    env.md_monitor.ready_percent = 100;
    env.sys.drive_cb.rst_n <= 1'b1;
    env.apb.read(REG_ID, value);
    expect_true(value == ID_VALUE, "ID read in the first cycle after reset");

    // Registers and sessions, run, then instruments while stopped
    env.configure(0, 0);
    env.apb.write(REG_CTRL, 1);
    env.drain();
    env.apb.write(REG_CTRL, 0);
    wait_idle();
    for (int i = 0; i < INSTRUMENTS; i++) if (env.config_.instr_configured[i]) env.write_instrument(i);
    env.book.reset();
    env.apb.write(REG_CTRL, 1);
    traffic.restart(now_ns() + 300, seed ^ 7, seed ^ 9, 64'h10_0000);
    traffic.skew_max_ns = 100;
    for (int i = 0; i < 800; i++) traffic.random_message();
    traffic.heartbeats_all();
    wait_sent();
    finish_check("reset_traffic");
  endtask

  function void check_quiet_in_reset();
    foreach (env.ports[p])
      if (env.ports[p].vif.source_cb.tready !== 1'b0) begin
        $error("reset: in_tready[%0d] high", p);
        failures++;
      end
    if (env.axi_vif.subordinate_cb.awvalid !== 1'b0 || env.axi_vif.subordinate_cb.wvalid !== 1'b0) begin
      $error("reset: journal awvalid or wvalid high");
      failures++;
    end
    if (env.apb_vif.requester_cb.pready !== 1'b0) begin
      $error("reset: pready high");
      failures++;
    end
  endfunction

  task wait_idle(int limit = 100000);
    logic [31:0] status;
    for (int i = 0; i < limit; i += 10) begin
      env.apb.read(REG_STATUS, status);
      if (status[0]) return;
      env.wait_cycles(10);
    end
    $error("STATUS.IDLE never set");
    failures++;
  endtask

  // --------------------------------------------------------------------------
  // Performance
  // --------------------------------------------------------------------------
  // Cycles from the ingress handshake of the client ID to its first report of a kind
  function longint port_latency(logic [47:0] client_id, int kind, logic [25:0] order_id = '0);
    longint accepted = -1;
    foreach (env.ports[p]) foreach (env.ports[p].log[i])
      if (env.ports[p].log[i].msg.client_id == client_id) accepted = env.ports[p].log[i].cycle;
    foreach (env.report_monitor.beats[i]) begin
      report_t report = env.report_monitor.beats[i];
      if (report.kind == kind && (kind == RPT_FILL ? report.order_id == order_id : report.tail == client_id))
        return env.report_monitor.cycles[i] - accepted;
    end
    return -1;
  endfunction

  task performance();
    longint ack_worst = 0, fill_worst = 0;
    longint record_accesses, level_accesses, free_accesses;
    real add_cost, cancel_cost;
    logic [25:0] ids[$];
    int adds = 64;
    int messages = 6000;
    void'($value$plusargs("MESSAGES=%d", messages));

    // Unloaded latency, hold window 0
    begin_test(0, 8, 64 * env.config_.num_lanes);
    traffic.gap_max_ns = 1;
    for (int trial = 0; trial < 4; trial++) begin
      msg_t rest, take;
      longint ack, fill;
      rest = traffic.add(2 * 256, trial, 1, traffic.base(trial) + 130, 10);
      traffic.clock_ns = now_ns();
      traffic.send(rest, 2, 0);
      env.wait_cycles(200);
      take = traffic.add(3 * 256, trial, 0, traffic.base(trial) + 130, 10);
      traffic.clock_ns = now_ns();
      traffic.send(take, 3, 0);
      env.wait_cycles(200);
      ack = port_latency(take.client_id, RPT_ACK);
      fill = port_latency(take.client_id, RPT_FILL, traffic.last_order_id());
      expect_true(ack >= 0 && fill >= 0, "acknowledgement and fill seen at the report port");
      ack -= ingress_cycles;
      fill -= ingress_cycles;
      if (ack > ack_worst) ack_worst = ack;
      if (fill > fill_worst) fill_worst = fill;
    end
    finish_check("latency");
    $display("performance: release to acknowledgement %0d cycles (target 24), release to first fill %0d cycles (target 32), ingress allowance %0d cycles",
             ack_worst, fill_worst, ingress_cycles);
    expect_true(ack_worst >= 0 && ack_worst <= 24, $sformatf("acknowledgement latency %0d <= 24", ack_worst));
    expect_true(fill_worst >= 0 && fill_worst <= 32, $sformatf("first-fill latency %0d <= 32", fill_worst));

    // Book RAM accesses per non-crossing add and per cancel
    begin_test(0, 8, 64 * env.config_.num_lanes);
    for (int i = 0; i < 32; i++) traffic.send(traffic.add(5 * 256, 10, 0, traffic.base(10) + 50 + i % 8, 5), 5);
    wait_sent();
    env.wait_cycles(300);
    hsm_ram_stats_pkg::clear();
    for (int i = 0; i < adds; i++) begin
      traffic.send(traffic.add(5 * 256, 10, 0, traffic.base(10) + 50 + i % 16, 5), 5);
      ids.push_back(traffic.last_order_id());
    end
    wait_sent();
    env.wait_cycles(300);
    record_accesses = hsm_ram_stats_pkg::total(record_ram);
    level_accesses = hsm_ram_stats_pkg::total(level_ram);
    free_accesses = hsm_ram_stats_pkg::total(free_ram);
    add_cost = real'(record_accesses + level_accesses) / adds;
    $display("performance: non-crossing add %0.2f book RAM accesses (target 4): record %0d level %0d, free queue %0d over %0d adds",
             add_cost, record_accesses, level_accesses, free_accesses, adds);
    hsm_ram_stats_pkg::print();
    hsm_ram_stats_pkg::clear();
    foreach (ids[i]) traffic.send(traffic.cancel(5 * 256, ids[i]), 5);
    wait_sent();
    env.wait_cycles(300);
    record_accesses = hsm_ram_stats_pkg::total(record_ram);
    level_accesses = hsm_ram_stats_pkg::total(level_ram);
    free_accesses = hsm_ram_stats_pkg::total(free_ram);
    cancel_cost = real'(record_accesses + level_accesses) / ids.size();
    $display("performance: cancel %0.2f book RAM accesses (target 5): record %0d level %0d, free queue %0d over %0d cancels",
             cancel_cost, record_accesses, level_accesses, free_accesses, ids.size());
    hsm_ram_stats_pkg::print();
    finish_check("ram accesses");
    expect_true(record_accesses + level_accesses > 0, "book RAM accesses counted");
    expect_true(add_cost <= 4.0, $sformatf("add costs %0.2f <= 4 accesses", add_cost));
    expect_true(cancel_cost <= 5.0, $sformatf("cancel costs %0.2f <= 5 accesses", cancel_cost));

    // Heartbeats alone enable no RAM
    hsm_ram_stats_pkg::clear();
    for (int i = 0; i < 20; i++) traffic.heartbeats_all();
    wait_sent();
    env.wait_cycles(100);
    expect_true(hsm_ram_stats_pkg::total("") == 0,
                $sformatf("heartbeats touch no RAM (%0d accesses)", hsm_ram_stats_pkg::total("")));

    measure_throughput("mixed", messages, 15, 10, 20, 0);
    measure_throughput("adds only", messages, 0, 0, 20, 0);
    measure_throughput("resting limit adds, no crossing", messages, 0, 0, 0, 1);
  endtask

  // Release rate with every port backlogged, window 8,191 ns, no backpressure
  task measure_throughput(string label, int messages, int cancels, int replaces, int crossing, bit plain);
    longint first_cycle[longint];
    int rate_start = messages / 5;
    int rate_end = messages * 3 / 5;
    real rate;
    logic [63:0] journal_stall, router_stall, released_total;
    logic [63:0] window_count[2];
    longint window_cycle[2];
    bit window_done = 0;
    begin_test(8191, 8, 64 * env.config_.num_lanes);
    traffic.gap_max_ns = 1;
    traffic.heartbeat_percent = 0;
    traffic.bad_percent = 0;
    traffic.mass_percent = 0;
    traffic.control_percent = 0;
    traffic.cancel_percent = cancels;
    traffic.replace_percent = replaces;
    traffic.cross_percent = crossing;
    if (plain) begin
      traffic.ioc_percent = 0;
      traffic.fok_percent = 0;
      traffic.market_percent = 0;
      traffic.post_only_percent = 0;
    end
    for (int i = 0; i < messages; i++) traffic.random_message();
    for (int p = 0; p < PORTS; p++) foreach (env.ports[p].pending[i]) env.ports[p].pending[i].arrival = 0;

    // Release rate over a window in which every port is backlogged
    fork
      begin
        while (env.report_monitor.beats.size() == 0) env.wait_cycles(1);
        env.wait_cycles(RATE_SETTLE_CYCLES);
        env.apb.read64(REG_CNT_RELEASED, window_count[0]);
        window_cycle[0] = env.sys.monitor_cb.cycle;
        env.wait_cycles(RATE_WINDOW_CYCLES);
        env.apb.read64(REG_CNT_RELEASED, window_count[1]);
        window_cycle[1] = env.sys.monitor_cb.cycle;
        window_done = 1;
      end
    join_none

    wait_sent();
    finish_check({"throughput ", label}, 600);
    env.apb.read64(REG_CNT_STALL_JOURNAL, journal_stall);
    env.apb.read64(REG_CNT_STALL_ROUTER, router_stall);
    env.apb.read64(REG_CNT_RELEASED, released_total);

    // The counter is trusted only after it agrees with the journal stream
    expect_true(released_total == 64'(messages),
                $sformatf("release counter %0d equals the %0d messages journaled", released_total, messages));
    if (window_done) begin
      rate = real'(window_count[1] - window_count[0]) / real'(window_cycle[1] - window_cycle[0]);
      $display("performance: release rate (%s) %0.4f messages a cycle, %0.1f M messages/s at 600 MHz over %0d cycles (target 300)",
               label, rate, rate * 600.0, window_cycle[1] - window_cycle[0]);
      // One release every two cycles; the two APB samples may differ by one cycle in phase
      expect_true(2 * (window_count[1] - window_count[0]) + 2 >= 64'(window_cycle[1] - window_cycle[0]),
                  $sformatf("release rate (%s) %0.1f M/s reaches 300", label, rate * 600.0));
    end else begin
      expect_true(0, "release rate window reported");
    end
    foreach (env.report_monitor.beats[i]) begin
      report_t report = env.report_monitor.beats[i];
      if (!first_cycle.exists(longint'(report.global_seq)))
        first_cycle[longint'(report.global_seq)] = env.report_monitor.cycles[i];
    end
    if (first_cycle.exists(rate_start) && first_cycle.exists(rate_end)) begin
      rate = real'(rate_end - rate_start) / real'(first_cycle[rate_end] - first_cycle[rate_start]);
      $display("performance: output rate (%s) %0.3f messages a cycle, %0.1f M messages/s at 600 MHz, release held %0d cycles by the journal and %0d by the router",
               label, rate, rate * 600.0, journal_stall, router_stall);
    end else begin
      expect_true(0, "throughput window reported");
    end
  endtask

  // --------------------------------------------------------------------------
  // Second review cases
  // --------------------------------------------------------------------------
  // A rejected message with a valid timestamp keeps its own place
  task review_reject_timestamp();
    logic [255:0] reports[2][$];
    logic [255:0] records[2][$];
    longint start_tod;
    env.config_.hold_window = 800;
    env.standard_tables();
    env.config_.add_session(3 * 256 + 7, 2, 0, 0, 0);
    start_tod = now_ns() + 1000;
    for (int run = 0; run < 2; run++) begin
      env.sys.tod_offset = start_tod - ((env.sys.cycle + 1) * 5) / 3;
      env.reset_engine();
      env.configure();

      // Fixed start, because the time read after configuration depends on
      // the phase of the 5/3 ns tick at which the run began
      traffic.restart(start_tod + 6000, seed, seed ^ (run + 11));
      traffic.gap_max_ns = 10;
      for (int i = 0; i < 40; i++) begin
        int port = i % 6;
        msg_t msg;
        if (i % 5 == 2) begin
          msg = traffic.add(3 * 256 + 7, i % 8, 0, traffic.base(i % 8) + 100, 5);
          traffic.send(msg, 3, run == 0 ? 0 : 600);
        end else if (i % 5 == 4) begin
          msg = traffic.add(3 * 256 + 6, 0, 0, traffic.base(0) + 100, 0);
          traffic.send(msg, 3, run == 0 ? 600 : 0);
        end else begin
          msg = traffic.add(port * 256 + 1, i % 8, i % 2, traffic.base(i % 8) + 120 + i % 2, 5);
          traffic.send(msg, port, run == 0 ? 300 : 100);
        end
      end
      traffic.heartbeats_all();
      wait_sent();
      finish_check("review_reject_timestamp");
      foreach (env.released_late[i]) expect_true(!env.released_late[i], "no message late");
      reports[run] = env.report_monitor.beats;
      env.journal.stream(records[run]);
    end
    expect_true(reports[0].size() > 0 && reports[0] == reports[1], "reports identical under both arrival orders");
    expect_true(records[0] == records[1], "journal identical under both arrival orders");
  endtask

  // A replace naming an instrument of another lane leaves the order as it was
  task review_replace_lane();
    logic [25:0] id;
    int a = 2;
    begin_test(60, 8, 64 * env.config_.num_lanes);
    traffic.gap_max_ns = 20;
    traffic.send(traffic.add(a, 0, 0, traffic.base(0) + 100, 40), 0);
    id = traffic.last_order_id();
    traffic.send(traffic.replace(a, id, 1, traffic.base(1) + 100, 30), 0);
    traffic.send(traffic.replace(a, id, env.config_.num_lanes, traffic.base(env.config_.num_lanes) + 100, 30), 0);
    traffic.send(traffic.add(a, 0, 1, traffic.base(0) + 100, 15), 0);
    traffic.send(traffic.cancel(a, id), 0);
    wait_sent();
    finish_check("review_replace_lane");
    expect_true(env.book.reject_count[R_INSTRUMENT_MISMATCH] == 2, "both replaces rejected");
    expect_true(env.config_.num_lanes > 1, "test built with several lanes");
  endtask

  // A cancel or replace of a transient ID is rejected
  task review_cancel_transient();
    logic [25:0] id;
    int a = 2;
    begin_test(60);
    traffic.gap_max_ns = 20;
    traffic.send(traffic.add(a, 0, 1, traffic.base(0) + 100, 5), 0);
    traffic.send(traffic.add(a, 0, 0, traffic.base(0) + 100, 20, TIF_IOC), 0);
    id = traffic.last_order_id();
    traffic.send(traffic.cancel(a, id), 0);
    traffic.send(traffic.replace(a, id, 0, traffic.base(0) + 90, 5), 0);
    traffic.send(traffic.add(a, 0, 0, traffic.base(0) + 100, 20, TIF_FOK), 0);
    id = traffic.last_order_id();
    traffic.send(traffic.cancel(a, id), 0);
    traffic.send(traffic.cancel(a, id & 26'h1FF_FFFF), 0);
    wait_sent();
    finish_check("review_cancel_transient");
    expect_true(id[25] == 1'b1, "FOK took a transient ID");
    expect_true(env.book.reject_count[R_UNKNOWN_ORDER] == 4, "transient cancels and replace rejected");
  endtask

  // The journal stalls at the consumer pointer instead of overwriting
  task review_journal_consumer();
    int messages = 420;
    env.config_.jrn_pages_log2 = 0;
    env.config_.jrn_consumer = 0;
    begin_test(60);
    traffic.gap_max_ns = 3;
    traffic.heartbeat_percent = 0;
    for (int i = 0; i < messages; i++) traffic.random_message();
    for (longint consumer = 0; consumer < messages; consumer += 100) begin
      env.wait_cycles(6000);
      env.move_bursts();
      expect_true(env.journal.next_free <= consumer + 128,
                  $sformatf("journal holds at %0d records with consumer %0d", env.journal.next_free, consumer));
      expect_true(env.journal.next_free >= (consumer + 128 < messages ? consumer + 112 : 0),
                  $sformatf("journal reached %0d records with consumer %0d", env.journal.next_free, consumer));
      env.write_consumer(consumer + 100);
    end
    env.write_consumer(1 << 20);
    wait_sent();
    finish_check("review_journal_consumer");
    expect_true(env.released.size() == env.sequencer.queued.size(), "no record lost");
  endtask

  // Error responses on two bursts, then a retry
  task journal_error_retry();
    logic [31:0] status;
    logic [63:0] committed;
    begin_test(60);
    env.dram.error_bursts = '{2, 3};
    env.dram.b_delay_max = 300;
    env.config_.jrn_idle_flush = 8;
    traffic.gap_max_ns = 3;
    traffic.heartbeat_percent = 0;
    for (int i = 0; i < 400; i++) traffic.random_message();
    env.wait_cycles(8000);
    env.apb.read(REG_JRN_STATUS, status);
    $display("journal_error_retry: JRN_STATUS %08h after %0d error responses", status, env.dram.errors_sent);
    expect_true(env.dram.errors_sent == 2, "both failing bursts outstanding together");
    expect_true(status[0] == 1'b1, "JRN_STATUS.ERROR set");
    expect_true(int'(status[7:4]) == env.dram.errors_sent, "JRN_STATUS.FAILED counts the failed bursts");
    env.apb.read(REG_STATUS, status);
    expect_true(status[1] == 1'b1, "STATUS.JRN_ERROR set");

    // A burst that fails after a retry needs a retry of its own
    for (int round = 0; round < 4; round++) begin
      env.apb.read(REG_JRN_STATUS, status);
      if (!status[0]) break;
      env.apb.write(REG_JRN_RETRY, 1);
      env.wait_cycles(4000);
    end
    expect_true(env.dram.errors_sent == 2, $sformatf("two bursts failed (%0d)", env.dram.errors_sent));
    wait_sent();
    finish_check("journal_error_retry");
    env.apb.read(REG_JRN_STATUS, status);
    expect_true(status[0] == 1'b0 && status[7:4] == 0, "error cleared after the retry");
    env.apb.read64(REG_JRN_COMMIT_LO, committed);
    expect_true(committed == 64'(env.released.size()),
                $sformatf("JRN_COMMIT %0d equals %0d records", committed, env.released.size()));
  endtask

  // FOK with STP and same-firm or iceberg quantity in range
  task review_fok_stp();
    int own = 0 * 256 + 2;
    int mate = 5 * 256 + 2;
    int other = 1 * 256 + 2;
    int fok_fills;
    begin_test(60);
    traffic.gap_max_ns = 20;
    expect_true(env.config_.sess_firm[own] == env.config_.sess_firm[mate], "same-firm sessions");
    expect_true(env.config_.sess_firm[own] != env.config_.sess_firm[other], "other-firm session");

    // Cancel-both: same-firm order at the second level
    traffic.send(traffic.add(other, 20, 1, traffic.base(20) + 130, 30), 1);
    traffic.send(traffic.add(mate, 20, 1, traffic.base(20) + 131, 50), 5);
    traffic.send(traffic.add(other, 20, 1, traffic.base(20) + 131, 40), 1);
    traffic.send(traffic.add(own, 20, 0, traffic.base(20) + 131, 100, TIF_FOK, 0, 0, STP_BOTH), 0);

    // Cancel-aggressor: an iceberg ahead of a same-firm order
    traffic.send(traffic.add(other, 21, 1, traffic.base(21) + 130, 100, TIF_REST, 0, 0, 0, 10), 1);
    traffic.send(traffic.add(mate, 21, 1, traffic.base(21) + 130, 20), 5);
    traffic.send(traffic.add(own, 21, 0, traffic.base(21) + 130, 50, TIF_FOK, 0, 0, STP_AGGRESSOR), 0);

    // Cancel-resting: same-firm quantity does not count
    traffic.send(traffic.add(mate, 22, 1, traffic.base(22) + 130, 60), 5);
    traffic.send(traffic.add(other, 22, 1, traffic.base(22) + 130, 30), 1);
    traffic.send(traffic.add(own, 22, 0, traffic.base(22) + 130, 50, TIF_FOK, 0, 0, STP_RESTING), 0);
    wait_sent();
    finish_check("review_fok_stp");
    fok_fills = 0;
    foreach (env.book.reports[i])
      if (env.book.reports[i].kind == RPT_FILL && env.book.reports[i].session == 12'(own)) fok_fills++;
    expect_true(fok_fills == 0, "no FOK filled");
    expect_true(env.book.cancel_count[C_FOK] == 3, "three FOK cancels");
  endtask

  // --------------------------------------------------------------------------
  // Corner cases
  // --------------------------------------------------------------------------
  // Exhausted store, stale cancel after slot reuse, stale cancel after IOC churn
  task corner_store();
    logic [25:0] first, reused, filled;
    int a = 2;
    int slots = env.config_.lane_slots;
    begin_test(60);
    traffic.gap_max_ns = 2;
    traffic.send(traffic.add(a, 0, 1, traffic.base(0) + 200, 5), 0);
    filled = traffic.last_order_id();
    traffic.send(traffic.add(1 * 256 + 2, 0, 0, traffic.base(0) + 200, 5), 1);
    for (int i = 0; i < 300; i++) traffic.send(traffic.add(a, 1, i % 2, traffic.base(1) + 100, 1, TIF_IOC), 0);
    traffic.send(traffic.cancel(a, filled), 0);
    for (int i = 0; i < slots; i++) begin
      traffic.send(traffic.add(2 * 256 + 2, 2 + i % 8, 0, traffic.base(2 + i % 8) + 10 + i % 100, 1), 2);
      if (i == 5) first = traffic.last_order_id();
      if (i % 256 == 255) wait_sent();
    end
    traffic.send(traffic.add(2 * 256 + 2, 2, 0, traffic.base(2) + 10, 1), 2);
    traffic.send(traffic.cancel(2 * 256 + 2, first), 2);
    traffic.send(traffic.add(2 * 256 + 2, 2, 0, traffic.base(2) + 11, 1), 2);
    reused = traffic.last_order_id();
    traffic.send(traffic.cancel(2 * 256 + 2, first), 2);
    traffic.send(traffic.add(2 * 256 + 2, 2, 0, traffic.base(2) + 11, 1), 2);
    wait_sent();
    finish_check("corner_store", 800);
    expect_true(env.book.reject_count[R_NO_FREE_SLOT] >= 2, "exhausted store rejects");
    expect_true(reused[22:8] == first[22:8] && reused[7:0] == first[7:0] + 1, "slot reused with the next generation");
  endtask

  // An empty mass cancel between frees and free-queue allocations
  task corner_mass_refill();
    logic [25:0] ids[$];
    int owner = 2 * 256 + 2;
    int slots = env.config_.lane_slots;
    begin_test(60);
    traffic.gap_max_ns = 2;
    for (int i = 0; i < slots; i++) begin
      traffic.send(traffic.add(owner, 2 + i % 8, 0, traffic.base(2 + i % 8) + 10 + i % 100, 1), 2);
      ids.push_back(traffic.last_order_id());
      if (i % 256 == 255) wait_sent();
    end
    for (int i = 0; i < 40; i++) traffic.send(traffic.cancel(owner, ids[i * 97 % slots]), 2);
    traffic.send(traffic.mass_cancel(6 * 256 + 1, 0, 6 * 256 + 1), 6);
    for (int i = 0; i < 30; i++) traffic.send(traffic.add(owner, 3, 1, traffic.base(3) + 200, 1), 2);
    wait_sent();
    finish_check("corner_mass_refill", 800);
  endtask

  // Mass cancel of a nearly full store; the other session keeps its place
  task corner_mass_full();
    int owner = 2 * 256 + 2;
    int other = 3 * 256 + 2;
    begin_test(60);
    traffic.gap_max_ns = 2;
    for (int i = 0; i < env.config_.lane_slots - 100; i++) begin
      traffic.send(traffic.add(owner, i % 8, 0, traffic.base(i % 8) + 10 + i % 50, 1), 2);
      if (i % 97 == 0) traffic.send(traffic.add(other, i % 8, 0, traffic.base(i % 8) + 10 + i % 50, 2), 3);
      if (i % 256 == 255) wait_sent();
    end
    traffic.send(traffic.mass_cancel(owner, 0, owner), 2);
    for (int i = 0; i < 8; i++) traffic.send(traffic.add(other + 1, i, 1, 0, 500, TIF_IOC, 1), 3);
    wait_sent();
    finish_check("corner_mass_full", 2000);
    expect_true(env.book.cancel_count[C_MASS] == env.config_.lane_slots - 100, "one report per cancelled order");
  endtask

  // A sweep of 40 levels, then of all 256 with cancel-resting in the middle
  task corner_sweep();
    int own = 0 * 256 + 2;
    int mate = 5 * 256 + 2;
    int other = 1 * 256 + 2;
    begin_test(60);
    traffic.gap_max_ns = 2;

    // partial sweep of 40 levels first
    for (int level = 0; level < 40; level++) begin
      traffic.send(traffic.add(other, 31, 1, traffic.base(31) + level, 2), 1);
    end
    wait_sent();
    traffic.send(traffic.add(own, 31, 0, traffic.base(31) + 39, 80, TIF_IOC), 0);
    wait_sent();

    for (int level = 0; level < LEVELS; level++) begin
      traffic.send(traffic.add(other, 30, 1, traffic.base(30) + level, 2), 1);
      if (level == 128) traffic.send(traffic.add(mate, 30, 1, traffic.base(30) + level, 3), 5);
    end
    wait_sent();
    traffic.send(traffic.add(own, 30, 0, 0, 600, TIF_IOC, 1, 0, STP_RESTING), 0);
    wait_sent();
    finish_check("corner_sweep", 800);
    expect_true(env.book.cancel_count[C_STP_RESTING] == 1, "STP fired mid-sweep");
    expect_true(env.book.open_orders() == 0, "all 256 levels swept");
  endtask

  // A port whose heartbeats stop holds releases to the time rule
  task corner_silent_port();
    int kept = 0;
    begin_test(400);
    traffic.skew_max_ns = 200;
    for (int i = 0; i < 400; i++) begin
      traffic.random_message();
      if (i % 16 == 15) traffic.heartbeats_all(traffic.timing.range(0, 200));
    end

    // Port 15 goes quiet after its first few messages, heartbeats included
    for (int i = 0; i < env.ports[PORTS - 1].pending.size(); i++) begin
      if (kept < 10) kept++;
      else begin
        env.ports[PORTS - 1].pending.delete(i);
        i--;
      end
    end
    wait_sent();
    finish_check("corner_silent_port");
  endtask

  // --------------------------------------------------------------------------
  // Dispatch
  // --------------------------------------------------------------------------
  virtual task run(string name);
    case (name)
      "smoke_types":             smoke_types();
      "smoke_rejects":           smoke_rejects();
      "random_matching":         random_matching();
      "fair_sequencing":         fair_sequencing();
      "replay":                  replay();
      "reset_traffic":           reset_traffic();
      "performance":             performance();
      "review_reject_timestamp": review_reject_timestamp();
      "review_replace_lane":     review_replace_lane();
      "review_cancel_transient": review_cancel_transient();
      "review_journal_consumer": review_journal_consumer();
      "review_fok_stp":          review_fok_stp();
      "journal_error_retry":     journal_error_retry();
      "corner_store":            corner_store();
      "corner_sweep":            corner_sweep();
      "corner_mass_full":        corner_mass_full();
      "corner_mass_refill":      corner_mass_refill();
      "corner_silent_port":      corner_silent_port();
      "seq_wrap_primary", "seq_wrap_off", "seq_base_writes", "apb_reset_pready", "auction_reset_hold": begin
        hsm_tb_tests_edges edges = new(env, seed);
        edges.run(name);
        failures += edges.failures;
      end
      default: begin
        $error("unknown test %s", name);
        failures++;
      end
    endcase
  endtask
endclass
