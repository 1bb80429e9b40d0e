// ============================================================================
// hsm_tb_tests_session.svh : top-level tests of session protection and counters
// ============================================================================

class hsm_tb_tests_session extends hsm_tb_tests_auction;
  localparam int PORT_COUNTERS = 12'h200;
  localparam int LANE_COUNTERS = 12'h400;
  localparam int REG_ACTIVITY  = 12'h01C;

  // Counter values read while traffic runs, highest per address
  logic [63:0] counter_seen[int];
  bit watch_stop;
  bit watch_running;

  function new(hsm_tb_env env, bit [63:0] seed);
    super.new(env, seed);
  endfunction

  // ==========================================================================
  // Helpers
  // ==========================================================================
  task apb_kill(int session, bit expect_error = 0);
    env.apb.write(REG_KILL_SESSION, session, expect_error);
    if (!expect_error) begin
      env.sequencer.note_apb_kill(session, env.sys.monitor_cb.cycle);
      traffic.shadow_sequencer.killed[session] = 1;
    end
  endtask

  task clear_kill(int session);
    env.config_.sess_killed[session] = 0;
    env.write_session(session);
    traffic.shadow_sequencer.killed[session] = 0;
  endtask

  task read_session(int session, output logic [127:0] entry, output logic [2:0] flags);
    logic [31:0] word;
    env.apb.write(REG_SESS_INDEX, session);
    env.apb.write(REG_SESS_CMD, 1);
    for (int w = 0; w < 4; w++) begin
      env.apb.read(REG_SESS_DATA0 + 4 * w, word);
      entry[32*w+:32] = word;
    end
    env.apb.read(REG_SESS_FLAGS, word);
    flags = word[2:0];
  endtask

  // Throttle state of each session against the model after the replay
  task check_tat(int sessions[$]);
    logic [127:0] entry;
    logic [2:0] flags;
    foreach (sessions[i]) begin
      read_session(sessions[i], entry, flags);
      expect_true(entry[127:64] == env.sequencer.tat[sessions[i]],
                  $sformatf("session %0h tat %0d, model %0d", sessions[i], entry[127:64],
                            env.sequencer.tat[sessions[i]]));
    end
  endtask

  function void send_at(msg_t msg, int port, longint timestamp);
    msg.timestamp = 64'(timestamp);
    traffic.send(msg, port, 0, 1);
  endfunction

  // Position of a message in the release order, -1 when not released
  function int release_index(logic [47:0] client_id);
    foreach (env.released[n]) if (env.sequencer.queued[env.released[n]].msg.client_id == client_id) return n;
    return -1;
  endfunction

  function int verdict_of(logic [47:0] client_id);
    foreach (env.sequencer.queued[i])
      if (!env.sequencer.queued[i].injected && env.sequencer.queued[i].msg.client_id == client_id)
        return env.sequencer.queued[i].verdict;
    return -1;
  endfunction

  function int reports_seen(int kind, int reason);
    int count = 0;
    foreach (env.report_monitor.beats[i]) begin
      report_t report = env.report_monitor.beats[i];
      if (report.kind == kind && report.reason == reason) count++;
    end
    return count;
  endfunction

  // ==========================================================================
  // Counters
  // ==========================================================================
  function bit counter_monotonic(int address);
    return !(address >= LANE_COUNTERS && (address % 12'h40 == 12'h20 || address % 12'h40 == 12'h28));
  endfunction

  function void counter_addresses(ref int addresses[$]);
    addresses.delete();
    for (int a = REG_CNT_RELEASED; a <= REG_CNT_MD_UPDATES; a += 8) addresses.push_back(a);
    for (int p = 0; p < PORTS; p++) for (int k = 0; k < 4; k++) addresses.push_back(PORT_COUNTERS + 12'h20 * p + 8 * k);
    for (int l = 0; l < MAX_LANES; l++) for (int k = 0; k < 6; k++) addresses.push_back(LANE_COUNTERS + 12'h40 * l + 8 * k);
  endfunction

  // Counter values from the models, none for the stall counters
  function void expected_counters(ref logic [63:0] expected[int]);
    int addresses[$];
    expected.delete();
    counter_addresses(addresses);
    foreach (addresses[i]) expected[addresses[i]] = 0;
    expected.delete(REG_CNT_STALL_JOURNAL);
    expected.delete(REG_CNT_STALL_ROUTER);

    foreach (env.sequencer.queued[i]) begin
      queued_t item = env.sequencer.queued[i];
      int group = PORT_COUNTERS + 12'h20 * item.port;
      if (item.verdict == R_ACCEPTED) expected[group]++;
      else expected[group + 8]++;
      if (item.verdict == R_THROTTLED) expected[group + 12'h10]++;
    end
    foreach (env.released[n]) if (env.released_late[n]) begin
      expected[PORT_COUNTERS + 12'h20 * env.sequencer.queued[env.released[n]].port + 12'h18]++;
      expected[REG_CNT_LATE]++;
    end
    expected[REG_CNT_RELEASED] = env.released.size();

    expected[REG_CNT_REPORTS] = env.book.reports.size();
    foreach (env.book.reports[i]) begin
      report_t report = env.book.reports[i];
      int group = LANE_COUNTERS + 12'h40 * id_lane(32'(report.order_id));
      if (report.kind == RPT_REJECT) expected[REG_CNT_REJECTS]++;
      if (report.kind == RPT_ACK) expected[group]++;
      if (report.kind == RPT_CANCELLED) expected[group + 8]++;
    end
    expected[REG_CNT_MD_UPDATES] = env.book.updates.size();
    foreach (env.book.updates[i]) begin
      md_t update = env.book.updates[i];
      int group = LANE_COUNTERS + 12'h40 * env.config_.instr_lane[update.instrument];
      if (update.kind == MD_TRADE) begin
        expected[REG_CNT_FILLS]++;
        expected[group + 12'h10]++;
      end
      if (update.kind == MD_AUCTION) expected[group + 12'h18]++;
    end
    for (int l = 0; l < env.config_.num_lanes; l++) begin
      expected[LANE_COUNTERS + 12'h40 * l + 12'h20] = env.book.lanes[l].slots.num();
      expected[LANE_COUNTERS + 12'h40 * l + 12'h28] = env.config_.lane_slots - env.book.lanes[l].slots.num();
    end
  endfunction

  // Every counter against the models, read LO then HI
  task check_counters(string when);
    logic [63:0] expected[int];
    logic [63:0] value;
    int mismatches = 0;
    expected_counters(expected);
    foreach (expected[address]) begin
      env.apb.read64(address, value);
      if (value !== expected[address]) begin
        if (mismatches++ < 100)
          $error("counters %s: %03h reads %0d, model %0d", when, address, value, expected[address]);
        failures++;
      end
      if (counter_seen.exists(address) && counter_monotonic(address) && counter_seen[address] > expected[address]) begin
        $error("counters %s: %03h read %0d during traffic, above its final %0d", when, address, counter_seen[address],
               expected[address]);
        failures++;
      end
    end
    $display("counters %s: %0d compared, %0d differ", when, expected.num(), mismatches);
  endtask

  // Read the counting registers while traffic runs, none may go backwards.
  // The APB agent takes one access at a time, so stop the reader before
  // any other register access.
  task watch_counters(int spacing);
    int addresses[$];
    logic [63:0] value;
    counter_addresses(addresses);
    while (!watch_stop) begin
      foreach (addresses[i]) begin
        if (watch_stop) break;
        if (!counter_monotonic(addresses[i])) continue;
        env.apb.read64(addresses[i], value);
        if (counter_seen.exists(addresses[i]) && value < counter_seen[addresses[i]]) begin
          $error("counters: %03h went from %0d to %0d during traffic", addresses[i], counter_seen[addresses[i]], value);
          failures++;
        end
        if (!counter_seen.exists(addresses[i]) || value > counter_seen[addresses[i]]) counter_seen[addresses[i]] = value;
      end
      env.wait_cycles(spacing);
    end
  endtask

  task start_watch(int spacing);
    watch_stop = 0;
    watch_running = 1;
    fork
      begin
        watch_counters(spacing);
        watch_running = 0;
      end
    join_none
  endtask

  task stop_watch();
    watch_stop = 1;
    while (watch_running) @(env.sys.monitor_cb);
  endtask

  // ==========================================================================
  // Kill by control message
  // ==========================================================================
  task kill_session();
    int victim = 6 * 256 + 3;
    begin_test(60);
    traffic.gap_max_ns = 10;
    for (int i = 0; i < 40; i++) traffic.send(traffic.add(victim, i % 4, i % 2, traffic.base(i % 4) + (i % 2 ? 140 : 110), 3), 6);
    traffic.send(traffic.add(6 * 256 + 4, 0, 0, traffic.base(0) + 110, 3), 6);
    traffic.send(traffic.control(6 * 256, ACTION_KILL, 0, 0, 0, victim), 6);
    traffic.send(traffic.add(victim, 0, 0, traffic.base(0) + 110, 3), 6);
    wait_sent();
    finish_check("kill_session");
    expect_true(env.book.cancel_count[C_KILL] == 40, "every order of the session cancelled");
  endtask

  // In-band and APB kills while the target's orders wait in the port queue
  task kill_queued();
    int victim = 6 * 256 + 3;
    int second = 6 * 256 + 4;
    begin_test(8191);
    traffic.gap_max_ns = 4;
    for (int i = 0; i < 30; i++) traffic.send(traffic.add(victim, i % 4, i % 2, traffic.base(i % 4) + (i % 2 ? 140 : 110), 2), 6);
    traffic.send(traffic.control(6 * 256, ACTION_KILL, 0, 0, 0, victim), 6);
    for (int i = 0; i < 5; i++) traffic.send(traffic.add(victim, 0, 0, traffic.base(0) + 111, 2), 6);
    for (int i = 0; i < 20; i++) traffic.send(traffic.add(second, i % 4, i % 2, traffic.base(i % 4) + (i % 2 ? 141 : 109), 2), 6);
    wait_sent();

    // Nothing is released before the hold window, so the APB kill finds the
    // target's orders still queued
    expect_true(env.report_monitor.beats.size() == 0, "orders still queued at the APB kill");
    apb_kill(second);
    for (int i = 0; i < 5; i++) traffic.send(traffic.add(second, 1, 1, traffic.base(1) + 150, 2), 6);
    traffic.send(traffic.add(6 * 256 + 5, 0, 0, traffic.base(0) + 112, 3), 6);
    wait_sent();

    // The first release waits out the hold window, so the drain must too
    finish_check("kill_queued", 6000);
    check_counters("kill_queued");
    expect_true(env.book.cancel_count[C_KILL] == 50, "every queued order of both targets cancelled");
    expect_true(env.book.reject_count[R_SESSION_KILLED] == 10, "later orders of both targets rejected");
  endtask

  // Kill and mass cancel of one session in adjacent sequence numbers
  task kill_mass_adjacent();
    int first = 6 * 256 + 3;
    int second = 6 * 256 + 4;
    int third = 6 * 256 + 5;
    int fourth = 6 * 256 + 6;
    int sweeper = 7 * 256 + 1;
    int firm_sweeper = 7 * 256;
    longint stamp;
    msg_t kill[4];
    msg_t mass[4];
    env.standard_tables();
    env.config_.sess_firm[second]       = 40;
    env.config_.sess_firm[sweeper]      = 40;
    env.config_.sess_firm[fourth]       = 41;
    env.config_.sess_firm[firm_sweeper] = 41;
    begin_test(300, 8, 64, 0);
    traffic.gap_max_ns = 6;
    for (int i = 0; i < 12; i++) begin
      traffic.send(traffic.add(first, i % 3, 0, traffic.base(i % 3) + 100 + i % 5, 2), 6);
      traffic.send(traffic.add(second, i % 3, 1, traffic.base(i % 3) + 150 + i % 5, 2), 6);
      traffic.send(traffic.add(third, i % 3, 0, traffic.base(i % 3) + 90 + i % 5, 2), 6);
      traffic.send(traffic.add(fourth, i % 3, 1, traffic.base(i % 3) + 160 + i % 5, 2), 6);
    end
    stamp = traffic.clock_ns;

    // Mass cancel, then kill of the first session
    mass[0] = traffic.mass_cancel(first, 0, first);
    kill[0] = traffic.control(6 * 256, ACTION_KILL, 0, 0, 0, first);
    send_at(mass[0], 6, stamp + 10);
    send_at(kill[0], 6, stamp + 11);

    // Kill of the second session, then a firm mass cancel from another port
    kill[1] = traffic.control(6 * 256, ACTION_KILL, 0, 0, 0, second);
    mass[1] = traffic.mass_cancel(sweeper, 1, 40);
    send_at(kill[1], 6, stamp + 40);
    send_at(mass[1], 7, stamp + 41);

    // Kill, then the target's own mass cancel, which finds it killed
    kill[2] = traffic.control(6 * 256, ACTION_KILL, 0, 0, 0, third);
    mass[2] = traffic.mass_cancel(third, 0, third);
    send_at(kill[2], 6, stamp + 70);
    send_at(mass[2], 6, stamp + 71);

    // Firm mass cancel from another port, then the kill
    mass[3] = traffic.mass_cancel(firm_sweeper, 1, 41);
    kill[3] = traffic.control(6 * 256, ACTION_KILL, 0, 0, 0, fourth);
    send_at(mass[3], 7, stamp + 100);
    send_at(kill[3], 6, stamp + 101);
    traffic.clock_ns = stamp + 200;
    traffic.heartbeats_all();
    wait_sent();
    finish_check("kill_mass_adjacent");
    check_counters("kill_mass_adjacent");

    for (int pair = 0; pair < 4; pair++) begin
      int kill_at = release_index(kill[pair].client_id);
      int mass_at = release_index(mass[pair].client_id);
      expect_true(kill_at >= 0 && (kill_at == mass_at + 1 || mass_at == kill_at + 1),
                  $sformatf("pair %0d in adjacent sequence numbers (%0d, %0d)", pair, kill_at, mass_at));
    end
    expect_true(verdict_of(mass[2].client_id) == R_SESSION_KILLED, "mass cancel after the kill rejected");
    expect_true(env.book.cancel_count[C_MASS] == 24, "mass cancels ahead of the kill took the orders");
    expect_true(env.book.cancel_count[C_KILL] == 24, "kills ahead of the mass cancel took the orders");
  endtask

  // Kills of sessions that hold no order
  task kill_empty();
    int quiet = 6 * 256 + 3;
    int quiet_apb = 7 * 256 + 5;
    int unconfigured = 8 * 256 + 100;
    begin_test(60);
    traffic.gap_max_ns = 8;
    for (int i = 0; i < 6; i++) begin
      traffic.send(traffic.add(6 * 256 + 4, i % 2, 0, traffic.base(i % 2) + 100, 4), 6);
      traffic.send(traffic.add(7 * 256 + 4, i % 2, 1, traffic.base(i % 2) + 150, 4), 7);
    end
    traffic.send(traffic.control(6 * 256, ACTION_KILL, 0, 0, 0, quiet), 6);
    wait_sent();
    apb_kill(quiet_apb);
    env.wait_cycles(40);

    // A disabled port still injects, and its watermark of 0 is far below
    // the frontier, yet the kill is not late
    env.apb.write(REG_PORT_ENABLE, 16'hFEFF);
    env.sequencer.ports_toggled = 1;
    apb_kill(unconfigured);
    env.wait_cycles(40);
    env.apb.write(REG_PORT_ENABLE, 16'hFFFF);
    traffic.send(traffic.add(quiet, 0, 0, traffic.base(0) + 100, 4), 6);
    traffic.send(traffic.add(quiet_apb, 0, 0, traffic.base(0) + 100, 4), 7);
    traffic.send(traffic.add(unconfigured, 0, 0, traffic.base(0) + 100, 4), 8);
    traffic.send(traffic.add(6 * 256 + 4, 0, 0, traffic.base(0) + 100, 4), 6);
    wait_sent();
    finish_check("kill_empty");
    check_counters("kill_empty");
    expect_true(env.book.cancel_count[C_KILL] == 0, "no order cancelled");
    expect_true(reports_seen(RPT_CONTROL_ACK, 0) == 3, "three kills acknowledged");
    expect_true(env.sequencer.injected_below_frontier > 0, "a kill released below the frontier");
    expect_true(env.book.reject_count[R_SESSION_KILLED] == 2, "killed sessions rejected");
    expect_true(env.book.open_orders() == 13, "other orders untouched");
  endtask

  // Kills that fail their checks leave the target alone
  task kill_rejected();
    int target = 6 * 256 + 4;
    int remote = 7 * 256 + 4;
    begin_test(60);
    traffic.gap_max_ns = 8;
    for (int i = 0; i < 5; i++) begin
      traffic.send(traffic.add(target, 0, 0, traffic.base(0) + 100 + i, 2), 6);
      traffic.send(traffic.add(remote, 0, 1, traffic.base(0) + 150 + i, 2), 7);
    end
    traffic.send(traffic.control(6 * 256 + 3, ACTION_KILL, 0, 0, 0, target), 6);
    traffic.send(traffic.control(6 * 256, ACTION_KILL, 0, 0, 0, remote), 6);
    traffic.send(traffic.control(6 * 256 + 3, ACTION_KILL, 0, 0, 0, remote), 6);
    traffic.send(traffic.add(target, 0, 0, traffic.base(0) + 99, 2), 6);
    traffic.send(traffic.add(remote, 0, 1, traffic.base(0) + 151, 2), 7);

    // A session may kill itself
    for (int i = 0; i < 3; i++) traffic.send(traffic.add(7 * 256, 1, 0, traffic.base(1) + 90 + i, 2), 7);
    traffic.send(traffic.control(7 * 256, ACTION_KILL, 0, 0, 0, 7 * 256), 7);
    traffic.send(traffic.add(7 * 256, 1, 0, traffic.base(1) + 90, 2), 7);
    wait_sent();
    finish_check("kill_rejected");
    check_counters("kill_rejected");
    expect_true(env.book.reject_count[R_NO_PRIVILEGE] == 1, "kill without the control privilege rejected");
    expect_true(env.book.reject_count[R_BAD_FIELD] == 2, "kills of another port's session rejected");
    expect_true(env.book.cancel_count[C_KILL] == 3, "only the self-kill cancelled orders");
    expect_true(env.book.reject_count[R_SESSION_KILLED] == 1, "self-killed session rejected");
    expect_true(env.book.open_orders() == 12, "every order of both targets rests");
  endtask

  // A second KILL_SESSION write while the first waits for room in a full queue
  task kill_pending();
    int first = 9 * 256 + 3;
    int second = 9 * 256 + 4;
    logic [47:0] later_first[$];
    logic [47:0] later_second[$];
    logic [47:0] after_second[$];
    begin_test(60);

    // The kill waits for room in the queue, so it may land far from its write
    env.sequencer.kill_inject_cycles = 1_000_000;
    env.apb.write(REG_CTRL, 0);
    traffic.gap_max_ns = 1;
    for (int i = 0; i < 300; i++)
      traffic.send(traffic.add(i % 2 ? first : second, i % 4, 0, traffic.base(i % 4) + 60 + i % 50, 1), 9);
    env.wait_cycles(600);
    expect_true(env.ports[9].pending.size() > 0, "port queue full");
    apb_kill(first);
    env.wait_cycles(20);
    apb_kill(second, 1);
    env.apb.write(REG_CTRL, 1);
    wait_sent();
    for (int i = 0; i < 4; i++) begin
      msg_t msg = traffic.add(first, 0, 0, traffic.base(0) + 60, 1);
      traffic.send(msg, 9);
      later_first.push_back(msg.client_id);
      msg = traffic.add(second, 0, 0, traffic.base(0) + 60, 1);
      traffic.send(msg, 9);
      later_second.push_back(msg.client_id);
    end
    wait_sent();

    // Once the first kill is in, a new write is taken
    apb_kill(second);
    env.wait_cycles(40);
    for (int i = 0; i < 2; i++) begin
      msg_t msg = traffic.add(second, 0, 0, traffic.base(0) + 60, 1);
      traffic.send(msg, 9);
      after_second.push_back(msg.client_id);
    end
    wait_sent();
    finish_check("kill_pending");
    check_counters("kill_pending");
    foreach (later_first[i]) expect_true(verdict_of(later_first[i]) == R_SESSION_KILLED, "first target killed");
    foreach (later_second[i]) expect_true(verdict_of(later_second[i]) == R_ACCEPTED, "second write had no effect");
    foreach (after_second[i]) expect_true(verdict_of(after_second[i]) == R_SESSION_KILLED, "third write killed");
  endtask

  // Kill, clear the flag through the session window, trade again
  task kill_reenable();
    int victim = 6 * 256 + 3;
    logic [127:0] entry;
    logic [2:0] flags;
    begin_test(60);
    traffic.gap_max_ns = 8;
    for (int i = 0; i < 10; i++) traffic.send(traffic.add(victim, i % 2, 0, traffic.base(i % 2) + 100 + i, 2), 6);
    traffic.send(traffic.control(6 * 256, ACTION_KILL, 0, 0, 0, victim), 6);
    for (int i = 0; i < 3; i++) traffic.send(traffic.add(victim, 0, 0, traffic.base(0) + 100, 2), 6);
    wait_sent();
    env.drain();
    read_session(victim, entry, flags);
    expect_true(flags == 3'b111, $sformatf("flags %03b after the in-band kill", flags));
    clear_kill(victim);
    read_session(victim, entry, flags);
    expect_true(flags == 3'b011, $sformatf("flags %03b after the clear", flags));

    traffic.clock_ns = now_ns() + 200;
    for (int i = 0; i < 10; i++) traffic.send(traffic.add(victim, i % 2, 1, traffic.base(i % 2) + 160 + i, 2), 6);
    wait_sent();
    apb_kill(victim);
    env.wait_cycles(40);
    traffic.send(traffic.add(victim, 0, 0, traffic.base(0) + 100, 2), 6);
    wait_sent();
    env.drain();
    read_session(victim, entry, flags);
    expect_true(flags == 3'b111, $sformatf("flags %03b after the APB kill", flags));
    clear_kill(victim);

    traffic.clock_ns = now_ns() + 200;
    for (int i = 0; i < 5; i++) traffic.send(traffic.add(victim, 2, 0, traffic.base(2) + 100, 2), 6);
    wait_sent();
    finish_check("kill_reenable");
    expect_true(env.book.cancel_count[C_KILL] == 20, "both kills cancelled the orders of their time");
    expect_true(env.book.reject_count[R_SESSION_KILLED] == 4, "messages between kill and clear rejected");
    expect_true(env.book.open_orders() == 5, "orders after the clear rest");
  endtask

  // KILL_SESSION in the first cycle after reset, while tables are empty.
  // The kill keeps its port from idle, so it is released with the journal
  // and sequence registers at their reset values before the tables load.
  task kill_first_cycle();
    int victim = 5 * 256 + 3;
    logic [127:0] entry;
    logic [2:0] flags;
    env.config_.jrn_base = 0;
    env.config_.jrn_pages_log2 = 0;
    begin_test(60);
    traffic.gap_max_ns = 8;
    for (int i = 0; i < 20; i++) traffic.random_message();
    wait_sent();
    env.drain();

    // Reset in the middle of a kill scan, which must not go on afterwards
    for (int i = 0; i < 1500; i++) begin
      traffic.send(traffic.add(2 * 256 + 2, i % 8, 0, traffic.base(i % 8) + 20 + i % 40, 1), 2);
      if (i % 256 == 255) wait_sent();
    end
    wait_sent();
    traffic.send(traffic.control(2 * 256, ACTION_KILL, 0, 0, 0, 2 * 256 + 2), 2);
    wait_sent();
    while (reports_seen(RPT_CANCELLED, C_KILL) < 100) @(env.sys.monitor_cb);

    // Leave a KILL_SESSION pending at a full queue, so the reset must drop
    // it and the write after reset must not find it
    env.apb.write(REG_CTRL, 0);
    traffic.gap_max_ns = 1;
    for (int i = 0; i < 300; i++) traffic.send(traffic.add(9 * 256 + 4, i % 4, 0, traffic.base(i % 4) + 60, 1), 9);
    env.wait_cycles(600);
    expect_true(env.ports[9].pending.size() > 0, "port queue full before the reset");
    apb_kill(9 * 256 + 3);

    // A hung table access should fail the test quickly
    env.apb.wait_limit = 5000;
    env.sys.drive_cb.rst_n <= 1'b0;
    repeat (10) @(env.sys.monitor_cb);
    foreach (env.ports[p]) env.ports[p].flush();
    env.dram.reset();
    env.clear_state();
    env.sys.drive_cb.rst_n <= 1'b1;
    apb_kill(victim);
    env.wait_cycles(20);
    read_session(victim, entry, flags);
    expect_true(flags[2] && !flags[0], $sformatf("flags %03b, killed and unconfigured", flags));

    // Release the kill, then load the tables while stopped, leaving the
    // journal and sequence base as they are
    env.write_consumer(env.config_.jrn_consumer);
    env.apb.write(REG_CTRL, 1);
    env.drain();
    env.apb.write(REG_CTRL, 0);
    wait_idle();
    env.config_.sess_configured[victim] = 0;
    env.apb.write(REG_PORT_ENABLE, env.config_.port_enable_mask);
    begin
      int mask = 0;
      for (int l = 0; l < MAX_LANES; l++) if (env.config_.lane_enabled[l]) mask |= 1 << l;
      env.apb.write(REG_LANE_ENABLE, mask);
    end
    env.apb.write(REG_HOLD_WINDOW, env.config_.hold_window);
    env.apb.write(REG_JRN_IDLE_FLUSH, env.config_.jrn_idle_flush);
    for (int session = 0; session < 4096; session++)
      if (env.config_.sess_configured[session]) env.write_session(session);
    for (int i = 0; i < INSTRUMENTS; i++) if (env.config_.instr_configured[i]) env.write_instrument(i);
    env.apb.write(REG_CTRL, 1);

    traffic.restart(now_ns() + 300, seed ^ 3, seed ^ 5, 64'h20_0000);
    traffic.gap_max_ns = 8;
    traffic.send(traffic.add(victim, 0, 0, traffic.base(0) + 100, 2), 5);
    for (int i = 0; i < 60; i++) traffic.random_message();
    traffic.heartbeats_all();
    wait_sent();
    finish_check("kill_first_cycle");
    check_counters("kill_first_cycle");
    begin
      int acks = 0;
      foreach (env.report_monitor.beats[i]) begin
        report_t report = env.report_monitor.beats[i];
        if (report.kind == RPT_CONTROL_ACK && int'(report.session) == victim) acks++;
      end
      expect_true(acks == 1, "injected kill acknowledged");
    end
    expect_true(env.book.reject_count[R_SESSION_UNCONFIGURED] > 0, "victim still unconfigured");
  endtask

  // An APB kill keeps the watermark, so orders of other sessions already
  // stamped but still in flight are accepted, and it is never late
  task review_kill_watermark();
    int victim = 6 * 256 + 3;
    int other = 6 * 256 + 4;
    int lagging = 6 * 256 + 5;
    longint stamp;
    int logged;
    begin_test(2000);
    traffic.gap_max_ns = 5;
    for (int i = 0; i < 8; i++) traffic.send(traffic.add(victim, 0, 0, traffic.base(0) + 100 + i, 2), 6);
    for (int i = 0; i < 3; i++) traffic.send(traffic.add(lagging, 2, 1, traffic.base(2) + 150 + i, 2), 6);
    wait_sent();
    env.drain();

    stamp = now_ns() + 100;
    traffic.clock_ns = stamp;
    for (int i = 0; i < 40; i++) begin
      traffic.send(traffic.add(other, 1, i % 2, traffic.base(1) + (i % 2 ? 150 : 100), 2), 6, 900);
      traffic.send(traffic.add(7 * 256 + 4, 1, 1, traffic.base(1) + 160, 2), 7, 0);
    end
    logged = env.ports[6].log.size();
    while (env.ports[6].log.size() < logged + 20) @(env.sys.monitor_cb);
    apb_kill(victim);
    expect_true(env.ports[6].pending.size() > 0, "orders of another session in flight at the kill");
    expect_true(now_ns() > traffic.clock_ns, "time of day past the stamps of the orders in flight");
    traffic.send(traffic.add(victim, 0, 0, traffic.base(0) + 100, 2), 6, 900);
    wait_sent();
    env.drain();

    // A kill on a port whose watermark lags the release frontier
    traffic.clock_ns = now_ns() + 100;
    for (int i = 0; i < 20; i++) traffic.send(traffic.add(7 * 256 + 4, 1, 1, traffic.base(1) + 161, 2), 7, 0);
    wait_sent();
    env.drain();
    apb_kill(lagging);
    finish_check("review_kill_watermark");
    check_counters("review_kill_watermark");
    expect_true(env.book.reject_count[R_TS_BEHIND] == 0, "no order rejected as behind");
    expect_true(env.book.cancel_count[C_KILL] == 11, "resting orders of both targets cancelled");
    expect_true(env.sequencer.injected_below_frontier == 1, "lagging kill released below the frontier");
    expect_true(env.book.reject_count[R_SESSION_KILLED] == 1, "target rejected after the kill");
    foreach (env.released_late[n]) expect_true(!env.released_late[n], "no message late");
  endtask

  // ==========================================================================
  // Throttle
  // ==========================================================================
  // Directed bucket edges. Each message carries a verdict worked out by hand
  // from the token rule, which the model and the design must both give.
  task throttle_edges();
    int bucket = 5 * 256 + 3;
    int open_session = 8 * 256 + 3;
    int shallow = 9 * 256 + 3;
    int widest = 10 * 256 + 3;
    int far_tat = 11 * 256 + 3;
    int future = 12 * 256 + 3;
    int controller = 13 * 256;
    logic [47:0] clients[$];
    int verdicts[$];
    longint t0, t1;
    env.standard_tables();
    env.config_.set_throttle(bucket, 4, 12);
    env.config_.set_throttle(open_session, 0, 0);
    env.config_.set_throttle(shallow, 10, 5);
    env.config_.set_throttle(widest, 20'hF_FFFF, 28'hFFF_FFFF);
    env.config_.set_throttle(far_tat, 1, 100, 64'hFFFF_FFFF_FFF0_0000);
    env.config_.set_throttle(future, 4, 8);
    env.config_.set_throttle(controller, 4, 4);
    begin_test(200, 8, 64, 0);
    t0 = traffic.clock_ns + 200;
    env.config_.sess_tat[future] = 64'(t0 + 1000);
    env.write_session(future);
    traffic.shadow_sequencer.reset();

    // Full bucket of three, then empty
    for (int i = 0; i < 4; i++) throttle_send(bucket, 5, t0, i < 3 ? R_ACCEPTED : R_THROTTLED, clients, verdicts);

    // One nanosecond short of a token, then exactly one
    throttle_send(bucket, 5, t0 + 63, R_THROTTLED, clients, verdicts);
    throttle_send(bucket, 5, t0 + 64, R_ACCEPTED, clients, verdicts);
    throttle_send(bucket, 5, t0 + 64, R_THROTTLED, clients, verdicts);

    // Far past the refill cap the bucket holds three again. A rejected
    // message and a heartbeat take no token, a cancel does.
    t1 = t0 + 64 + 10 * 192;
    begin
      msg_t bad = traffic.add(bucket, 0, 0, traffic.base(0) + 100, 0);
      send_at(bad, 5, t1);
      clients.push_back(bad.client_id);
      verdicts.push_back(R_BAD_FIELD);
      send_at(traffic.heartbeat(bucket), 5, t1);
    end
    for (int i = 0; i < 2; i++) throttle_send(bucket, 5, t1, R_ACCEPTED, clients, verdicts);
    begin
      msg_t stale = traffic.cancel(bucket, make_order_id(0, 0, 4000, 9));
      send_at(stale, 5, t1);
      clients.push_back(stale.client_id);
      verdicts.push_back(R_ACCEPTED);
    end
    throttle_send(bucket, 5, t1, R_THROTTLED, clients, verdicts);

    // No interval, no throttle
    for (int i = 0; i < 10; i++) throttle_send(open_session, 8, t0, R_ACCEPTED, clients, verdicts);

    // Depth below one interval never holds a token
    for (int i = 0; i < 3; i++) throttle_send(shallow, 9, t0 + 1000 * i, R_THROTTLED, clients, verdicts);

    // Widest fields: 256 tokens and a fraction
    for (int i = 0; i < 257; i++) throttle_send(widest, 10, t0, i < 256 ? R_ACCEPTED : R_THROTTLED, clients, verdicts);

    // A tat near 2^64 stays in the future under exact arithmetic
    for (int i = 0; i < 3; i++) throttle_send(far_tat, 11, t0 + 500 * i, R_THROTTLED, clients, verdicts);

    // A tat written ahead of the traffic
    throttle_send(future, 12, t0, R_THROTTLED, clients, verdicts);
    throttle_send(future, 12, t0 + 935, R_THROTTLED, clients, verdicts);
    throttle_send(future, 12, t0 + 936, R_ACCEPTED, clients, verdicts);
    throttle_send(future, 12, t0 + 936, R_THROTTLED, clients, verdicts);
    throttle_send(future, 12, t0 + 1000, R_ACCEPTED, clients, verdicts);
    throttle_send(future, 12, t0 + 1000, R_THROTTLED, clients, verdicts);

    // A throttled kill leaves its target alive
    begin
      msg_t kills[2];
      msg_t later[2];
      for (int k = 0; k < 2; k++) begin
        kills[k] = traffic.control(controller, ACTION_KILL, 0, 0, 0, controller + 3 + k);
        send_at(kills[k], 13, t0);
        clients.push_back(kills[k].client_id);
        verdicts.push_back(k == 0 ? R_ACCEPTED : R_THROTTLED);
      end
      for (int k = 0; k < 2; k++) begin
        later[k] = traffic.add(controller + 3 + k, 2, 0, traffic.base(2) + 20, 1, TIF_IOC);
        send_at(later[k], 13, t0 + 100);
        clients.push_back(later[k].client_id);
        verdicts.push_back(k == 0 ? R_SESSION_KILLED : R_ACCEPTED);
      end
    end

    traffic.clock_ns = t0 + 3000;
    traffic.heartbeats_all();
    wait_sent();
    finish_check("throttle_edges");
    foreach (clients[i])
      expect_true(verdict_of(clients[i]) == verdicts[i],
                  $sformatf("message %0d (client %0h) verdict %0d, worked out %0d", i, clients[i],
                            verdict_of(clients[i]), verdicts[i]));
    check_tat('{bucket, shallow, widest, far_tat, future, controller});
    check_counters("throttle_edges");
  endtask

  function void throttle_send(int session, int port, longint timestamp, int verdict, ref logic [47:0] clients[$],
                              ref int verdicts[$]);
    msg_t msg = traffic.add(session, 2, 0, traffic.base(2) + 20 + clients.size() % 50, 1, TIF_IOC);
    send_at(msg, port, timestamp);
    clients.push_back(msg.client_id);
    verdicts.push_back(verdict);
  endfunction

  // Random rates, bursts, tat values and timestamp jumps
  task throttle_random();
    int messages = 3000;
    int throttled[$];
    int accepted = 0;
    void'($value$plusargs("MESSAGES=%d", messages));
    env.standard_tables();
    for (int p = 0; p < PORTS; p++)
      for (int k = 0; k < 8; k++) begin
        int session = p * 256 + k;
        int interval = traffic.random.range(1, 30);
        int burst = traffic.random.range(1, 6);
        if (!traffic.random.chance(60)) continue;
        env.config_.set_throttle(session, interval, burst * interval + traffic.random.below(interval),
                                 traffic.random.chance(30) ? 64'(now_ns() + traffic.random.range(0, 4000)) : 64'd0);
        throttled.push_back(session);
      end
    begin_test(300, 8, 64, 0);
    traffic.skew_max_ns = 120;
    traffic.gap_max_ns = 3;
    env.report_monitor.ready_percent = 85;
    env.md_monitor.ready_percent = 85;
    counter_seen.delete();
    start_watch(500);
    for (int i = 0; i < messages; i++) begin
      if (traffic.random.chance(2)) begin
        int port = traffic.random.below(PORTS);
        int session = traffic.pick_session(port);
        repeat (traffic.random.range(4, 12)) traffic.send(traffic.add(session, traffic.random.below(8), 0,
                                                                      traffic.base(0) + 60, 1, TIF_IOC), port);
      end
      if (traffic.random.chance(1)) traffic.clock_ns += traffic.random.range(500, 5000);
      traffic.random_message();
      if (i % 64 == 63) traffic.heartbeats_all();
      if (i % 256 == 255) wait_sent();
    end
    traffic.heartbeats_all();
    wait_sent();
    stop_watch();
    finish_check("throttle_random");
    foreach (env.sequencer.queued[i])
      foreach (throttled[s])
        if (int'(env.sequencer.queued[i].msg.session) == throttled[s] && env.sequencer.queued[i].verdict == R_ACCEPTED)
          accepted++;
    $display("throttle_random: %0d throttled sessions, %0d THROTTLED, %0d accepted from them", throttled.size(),
             env.book.reject_count[R_THROTTLED], accepted);
    expect_true(env.book.reject_count[R_THROTTLED] > 20, "buckets ran empty");
    expect_true(accepted > 100, "throttled sessions still trade");
    check_tat(throttled);
    check_counters("throttle_random");
  endtask

  // ==========================================================================
  // Counters after random traffic with kills and throttles
  // ==========================================================================
  task counters();
    int messages = 3000;
    void'($value$plusargs("MESSAGES=%d", messages));
    env.standard_tables();
    for (int p = 0; p < PORTS; p += 3) env.config_.set_throttle(p * 256 + 2, 8, 24);
    begin_test(300, 8, 64, 0);
    check_counters("after reset");
    traffic.skew_max_ns = 150;
    traffic.beyond_percent = 2;
    traffic.beyond_extra_ns = 200;
    env.report_monitor.ready_percent = 80;
    env.md_monitor.ready_percent = 80;
    env.dram.aw_ready_percent = 80;
    env.dram.b_delay_max = 20;
    counter_seen.delete();
    start_watch(300);
    for (int i = 0; i < messages; i++) begin
      traffic.random_message();
      if (i % 64 == 63) traffic.heartbeats_all();
      if (i % 500 == 250) begin
        int port = traffic.random.below(PORTS);
        traffic.send(traffic.control(port * 256, ACTION_KILL, 0, 0, 0, port * 256 + 7), port);
      end
      if (i % 256 == 255) wait_sent();
      if (i == messages / 2) begin
        wait_sent();
        stop_watch();
        apb_kill(3 * 256 + 6);
        start_watch(300);
      end
    end
    traffic.heartbeats_all();
    wait_sent();
    stop_watch();
    finish_check("counters");
    check_counters("counters");
    begin
      int late = 0;
      foreach (env.released_late[n]) late += env.released_late[n];
      $display("counters: %0d late messages", late);
      expect_true(late > 0, "late messages counted");
    end
  endtask

  // ==========================================================================
  // Activity enables
  // ==========================================================================
  // With the journal or an output channel disabled the engine stalls at that
  // unit, and setting the enable again lets everything out with nothing lost.
  // The enable is cleared while stopped and set again under traffic.
  task activity_stall();
    string unit_name[3] = '{"journal", "report channel", "market-data channel"};
    begin_test(60);
    traffic.gap_max_ns = 6;
    for (int unit = 0; unit < 3; unit++) begin
      int reports_before, updates_before, bursts_before;
      env.apb.write(REG_CTRL, 0);
      wait_idle();
      env.apb.write(REG_ACTIVITY, 7 & ~(1 << unit));
      env.apb.write(REG_CTRL, 1);
      reports_before = env.report_monitor.beats.size();
      updates_before = env.md_monitor.beats.size();
      bursts_before = env.dram.bursts_seen;
      traffic.clock_ns = now_ns() + 100;
      for (int i = 0; i < 150; i++) traffic.random_message();
      traffic.heartbeats_all();
      wait_sent();
      env.wait_cycles(3000);
      case (unit)
        0: expect_true(env.dram.bursts_seen == bursts_before && env.report_monitor.beats.size() == reports_before,
                       "nothing journaled or reported with the journal disabled");
        1: expect_true(env.report_monitor.beats.size() == reports_before, "no report with the report channel disabled");
        default: expect_true(env.md_monitor.beats.size() == updates_before,
                             "no update with the market-data channel disabled");
      endcase
      env.apb.write(REG_ACTIVITY, 7);
      env.drain();
      expect_true(env.report_monitor.beats.size() > reports_before && env.md_monitor.beats.size() > updates_before,
                  $sformatf("traffic out after the %s is enabled again", unit_name[unit]));
    end
    finish_check("activity_stall");
    check_counters("activity_stall");
  endtask

  // ==========================================================================
  // Kill or mass cancel of a full store's worth of orders
  // ==========================================================================
  // Lane 0 is filled with the victim's orders and, every 32nd order, one of
  // another session at the same level. The victim's remaining orders sit on
  // lane 1, so it holds LANE_SLOTS orders in all. After the kill the other
  // session's orders must fill in their original order.
  task full_store(bit by_mass);
    int victim = 2 * 256 + 2;
    int other = 3 * 256 + 2;
    int taker = 4 * 256 + 2;
    int slots = env.config_.lane_slots;
    int others = slots / 32;
    int reason = by_mass ? C_MASS : C_KILL;
    logic [25:0] other_ids[$];
    int other_levels[$];
    int position[logic [25:0]];
    int last_level = LEVELS;
    int last_position = -1;
    int filled = 0;
    bit in_order = 1;
    string name = by_mass ? "mass_full" : "kill_full";
    begin_test(60);
    expect_true(env.config_.num_lanes >= 2, "build with a second lane");
    traffic.gap_max_ns = 2;
    traffic.heartbeat_percent = 0;
    for (int i = 0; i < slots; i++) begin
      int level = 20 + (i / 32) % 64;
      if (i % 32 == 31) begin
        traffic.send(traffic.add(other, 0, 0, traffic.base(0) + level, 1), 3);
        position[traffic.last_order_id()] = other_ids.size();
        other_ids.push_back(traffic.last_order_id());
        other_levels.push_back(level);
      end else begin
        traffic.send(traffic.add(victim, 0, 0, traffic.base(0) + level, 1), 2);
      end
      if (i % 256 == 255) wait_sent();
    end
    for (int i = 0; i < others; i++) begin
      traffic.send(traffic.add(victim, 1, 0, traffic.base(1) + 20 + i % 64, 1), 2);
      if (i % 256 == 255) wait_sent();
    end
    wait_sent();
    expect_true(traffic.shadow_book.lanes[0].slots.num() == slots, "lane 0 full");

    counter_seen.delete();
    start_watch(2000);
    if (by_mass) traffic.send(traffic.mass_cancel(victim, 0, victim), 2);
    else traffic.send(traffic.control(2 * 256, ACTION_KILL, 0, 0, 0, victim), 2);
    traffic.send(traffic.add(taker, 0, 1, 0, others, TIF_IOC, 1), 4);
    wait_sent();
    env.drain(2000);
    stop_watch();
    finish_check(name, 2000);

    // One cancel report for each order, seen at the report port
    expect_true(reports_seen(RPT_CANCELLED, reason) == slots,
                $sformatf("%0d cancel reports for %0d orders", reports_seen(RPT_CANCELLED, reason), slots));

    // The other session's orders fill best level first, each level in time order
    foreach (env.report_monitor.beats[i]) begin
      report_t report = env.report_monitor.beats[i];
      if (report.kind != RPT_FILL || report.aggressor || int'(report.session) != other) continue;
      filled++;
      if (!position.exists(report.order_id)) begin
        in_order = 0;
        continue;
      end
      if (other_levels[position[report.order_id]] > last_level ||
          (other_levels[position[report.order_id]] == last_level && position[report.order_id] < last_position))
        in_order = 0;
      last_level = other_levels[position[report.order_id]];
      last_position = position[report.order_id];
    end
    expect_true(filled == others, $sformatf("%0d of %0d orders of the other session filled", filled, others));
    expect_true(in_order, "other session filled in price-time order");
    check_counters(name);
  endtask

  // ==========================================================================
  // Phase changes with disabled lanes
  // ==========================================================================
  // First sequence number of each segment between LANE_ENABLE changes
  logic [63:0] segment_seq[$];

  function void start_lanes();
    bit [MAX_LANES-1:0] mask;
    for (int l = 0; l < MAX_LANES; l++) mask[l] = env.config_.lane_enabled[l];
    env.book.enable_from.delete();
    env.book.enable_mask.delete();
    env.book.note_lane_enable(64'(env.config_.seq_base), mask);
    segment_seq.delete();
    segment_seq.push_back(64'(env.config_.seq_base));
  endfunction

  // Stop once every message is out, load LANE_ENABLE and run again. The
  // next sequence number is counted from the stimulus, and the model takes
  // the new enables from it on.
  task change_lanes(bit [MAX_LANES-1:0] mask);
    logic [63:0] next_seq;
    logic [63:0] counted = 64'(env.config_.seq_base) + 64'(traffic.shadow_sequencer.queued.size());
    traffic.heartbeats_all();
    wait_sent();
    env.drain();
    env.apb.write(REG_CTRL, 0);
    wait_idle();
    env.apb.read64(REG_NEXT_SEQ_LO, next_seq);
    expect_true(next_seq == counted, $sformatf("NEXT_SEQ %0d when stopped, %0d messages sent", next_seq, counted));
    env.apb.write(REG_LANE_ENABLE, 32'(mask));
    for (int l = 0; l < MAX_LANES; l++) env.config_.lane_enabled[l] = mask[l];
    env.book.note_lane_enable(counted, mask);
    segment_seq.push_back(counted);
    env.apb.write(REG_CTRL, 1);
    if (traffic.clock_ns < now_ns() + 300) traffic.clock_ns = now_ns() + 300;
  endtask

  function logic [47:0] sent(msg_t msg, int port);
    traffic.send(msg, port);
    return msg.client_id;
  endfunction

  // The report at the port that answers a message, found by its client ID
  function bit answer_of(logic [47:0] client_id, output report_t found);
    foreach (env.report_monitor.beats[i]) begin
      report_t report = env.report_monitor.beats[i];
      if (report.kind != RPT_FILL && report.tail == client_id) begin
        found = report;
        return 1;
      end
    end
    found = '0;
    return 0;
  endfunction

  function void expect_answer(logic [47:0] client_id, int kind, int reason, string what);
    report_t report;
    bit seen = answer_of(client_id, report);
    expect_true(seen && report.kind == kind && report.reason == reason,
                $sformatf("%s: report type %0d reason %0d (expected %0d, %0d)", what, seen ? report.kind : 0,
                          report.reason, kind, reason));
  endfunction

  // Sequence number of a message, from the report that answers it
  function logic [63:0] seq_of(logic [47:0] client_id);
    report_t report;
    if (!answer_of(client_id, report)) return '1;
    return report.global_seq;
  endfunction

  // An add acknowledged with no fill in its own message
  function void expect_rested(logic [47:0] client_id, string what);
    report_t report;
    int fills = 0;
    bit seen = answer_of(client_id, report);
    foreach (env.report_monitor.beats[i]) begin
      report_t other = env.report_monitor.beats[i];
      if (other.kind == RPT_FILL && other.global_seq == report.global_seq) fills++;
    end
    expect_true(seen && report.kind == RPT_ACK && fills == 0,
                $sformatf("%s: acknowledged %0b with %0d fills", what, seen && report.kind == RPT_ACK, fills));
  endfunction

  // Updates seen at the market-data port, by kind, instrument (-1 for any)
  // and a sequence range. Auctions count with volume, without, or both (-1).
  function int updates_seen(int kind, int instrument, logic [63:0] first_seq = 0, logic [63:0] last_seq = '1,
                            int with_volume = -1);
    int count = 0;
    foreach (env.md_monitor.beats[i]) begin
      md_t update = env.md_monitor.beats[i];
      if (update.kind != kind || update.global_seq < first_seq || update.global_seq > last_seq) continue;
      if (instrument >= 0 && int'(update.instrument) != instrument) continue;
      if (with_volume >= 0 && (update.quantity != 0) != with_volume) continue;
      count++;
    end
    return count;
  endfunction

  // Cancel reports of one message, on one instrument or any (-1)
  function int cancels_of(logic [63:0] at_seq, int instrument);
    int count = 0;
    foreach (env.report_monitor.beats[i]) begin
      report_t report = env.report_monitor.beats[i];
      if (report.kind == RPT_CANCELLED && report.global_seq == at_seq &&
          (instrument < 0 || int'(report.instrument) == instrument))
        count++;
    end
    return count;
  endfunction

  function bit auction_seen(int instrument, logic [63:0] at_seq, output md_t found);
    foreach (env.md_monitor.beats[i]) begin
      md_t update = env.md_monitor.beats[i];
      if (update.kind == MD_AUCTION && int'(update.instrument) == instrument && update.global_seq == at_seq) begin
        found = update;
        return 1;
      end
    end
    found = '0;
    return 0;
  endfunction

  function void expect_auction(int instrument, logic [63:0] at_seq, int level, int volume, int imbalance, bit side);
    md_t update;
    bit seen = auction_seen(instrument, at_seq, update);
    int price = env.config_.instr_base[instrument] + level;
    expect_true(seen && $signed(update.price) == price && update.quantity == volume && update.imbalance == imbalance &&
                update.side == side,
                $sformatf("instrument %0d uncross at seq %0d: seen %0b, price %0d volume %0d imbalance %0d side %0b %s",
                          instrument, at_seq, seen, $signed(update.price), update.quantity, update.imbalance,
                          update.side, $sformatf("(expected %0d %0d %0d %0b)", price, volume, imbalance, side)));
  endfunction

  // Books rebuilt from the level updates at the market-data port, apart
  // from the model. After the updates of each message no instrument in OPEN
  // may show a bid at or above its best offer.
  function bit book_crossed(ref longint shown[int], input int instrument);
    int best_bid = -1;
    int best_offer = LEVELS;
    for (int level = 0; level < LEVELS; level++) begin
      int bid_key = (instrument * 2) * LEVELS + level;
      int offer_key = (instrument * 2 + 1) * LEVELS + level;
      if (shown.exists(bid_key) && shown[bid_key] != 0) best_bid = level;
      if (best_offer == LEVELS && shown.exists(offer_key) && shown[offer_key] != 0) best_offer = level;
    end
    return best_bid >= 0 && best_offer < LEVELS && best_bid >= best_offer;
  endfunction

  function int crossed_seen();
    int phase_now[int];
    longint shown[int];
    bit touched[int];
    int crossed = 0;
    int count = env.md_monitor.beats.size();
    for (int i = 0; i < count; i++) begin
      md_t update = env.md_monitor.beats[i];
      md_t next;
      int instrument = int'(update.instrument);
      if (!phase_now.exists(instrument)) phase_now[instrument] = env.config_.instr_phase[instrument];
      if (update.kind == MD_PHASE) phase_now[instrument] = int'(update.phase);
      if (update.kind == MD_LEVEL)
        shown[(instrument * 2 + int'(update.side)) * LEVELS + int'($signed(update.price)) -
              env.config_.instr_base[instrument]] = longint'(update.quantity);
      touched[instrument] = 1;
      if (i + 1 < count) begin
        next = env.md_monitor.beats[i+1];
        if (next.global_seq == update.global_seq) continue;
      end
      foreach (touched[t])
        if (phase_now[t] == PHASE_OPEN && book_crossed(shown, t)) begin
          if (crossed++ < 10) $error("market data: instrument %0d crossed in OPEN after seq %0d", t, update.global_seq);
        end
      touched.delete();
    end
    return crossed;
  endfunction

  // --------------------------------------------------------------------------
  // Set-phase and set-reference of an instrument on a disabled lane
  // --------------------------------------------------------------------------
  task phase_lane_single();
    int target = 2;
    int neighbour = 6;
    int other = 1;
    int unconfigured = 100;
    logic [25:0] resting_id;
    logic [47:0] rejected[$];
    int reasons[$];
    logic [47:0] open_other, crossing_add, ioc, open_target, open_neighbour;
    logic [47:0] mass_off, mass_on, cancel_on;
    logic [63:0] disabled_from, enabled_from;

    env.standard_tables(8, 16, PHASE_PREOPEN);
    env.config_.add_instrument(unconfigured, 2, 40, 50000, 50128, PHASE_PREOPEN);
    env.config_.instr_configured[unconfigured] = 0;
    begin_test(60, 8, 16, 0);
    expect_true(env.config_.num_lanes == 4, "test built with four lanes");

    // An unconfigured entry that names lane 2, loaded while stopped
    env.apb.write(REG_CTRL, 0);
    wait_idle();
    env.write_instrument(unconfigured);
    env.apb.write(REG_CTRL, 1);
    start_lanes();
    traffic.gap_max_ns = 10;

    // Crossed call books, volume ties from 40 to 60 on the target
    bid(target, 60, 10);
    offer(target, 40, 10);
    bid(target, 30, 5);
    resting_id = traffic.last_order_id();
    bid(neighbour, 100, 8);
    offer(neighbour, 100, 8);
    bid(other, 120, 10);
    offer(other, 110, 5);
    bid(target, 10, 1, 0, THIRD);
    bid(3, 10, 1, 0, THIRD);

    // Lane 2 off
    change_lanes(4'b1011);
    disabled_from = segment_seq[$];
    rejected.push_back(sent(traffic.control(0, ACTION_PHASE, target, 0, PHASE_OPEN), 0));
    reasons.push_back(R_LANE_DISABLED);
    rejected.push_back(sent(traffic.control(0, ACTION_REFERENCE, target, 0, 0, traffic.base(target) + 44), 0));
    reasons.push_back(R_LANE_DISABLED);
    rejected.push_back(sent(traffic.control(0, ACTION_PHASE, neighbour, 0, PHASE_HALTED), 0));
    reasons.push_back(R_LANE_DISABLED);
    rejected.push_back(sent(traffic.control(0, ACTION_PHASE, unconfigured, 0, PHASE_OPEN), 0));
    reasons.push_back(R_UNKNOWN_INSTRUMENT);
    rejected.push_back(sent(traffic.control(0, ACTION_REFERENCE, unconfigured, 0, 0, 50100), 0));
    reasons.push_back(R_UNKNOWN_INSTRUMENT);
    rejected.push_back(sent(traffic.add(BUYER, target, 0, traffic.base(target) + 70, 5), 0));
    reasons.push_back(R_LANE_DISABLED);
    rejected.push_back(sent(traffic.replace(BUYER, resting_id, target, traffic.base(target) + 35, 3), 0));
    reasons.push_back(R_LANE_DISABLED);
    rejected.push_back(sent(traffic.cancel(BUYER, resting_id, target), 0));
    reasons.push_back(R_UNKNOWN_ORDER);
    open_other = sent(traffic.control(0, ACTION_PHASE, other, 0, PHASE_OPEN), 0);
    set_reference(5, traffic.base(5) + 120);
    rejected.push_back(sent(traffic.control(0, ACTION_PHASE, target, 0, PHASE_HALTED), 0));
    reasons.push_back(R_LANE_DISABLED);
    rejected.push_back(sent(traffic.add(SELLER, target, 1, traffic.base(target) + 20, 5), 1));
    reasons.push_back(R_LANE_DISABLED);
    rejected.push_back(sent(traffic.add(SELLER, target, 1, traffic.base(target) + 20, 5, TIF_IOC), 1));
    reasons.push_back(R_LANE_DISABLED);
    mass_off = sent(traffic.mass_cancel(THIRD, 0, THIRD), 2);

    // Lane 2 on again: the target is still in PREOPEN with its book crossed
    change_lanes(4'b1111);
    enabled_from = segment_seq[$];
    ioc = sent(traffic.add(THIRD, target, 1, traffic.base(target) + 20, 5, TIF_IOC), 2);
    crossing_add = sent(traffic.add(THIRD, target, 1, traffic.base(target) + 30, 6), 2);
    open_target = sent(traffic.control(0, ACTION_PHASE, target, 0, PHASE_OPEN), 0);
    open_neighbour = sent(traffic.control(0, ACTION_PHASE, neighbour, 0, PHASE_OPEN), 0);
    bid(target, 45, 3);
    offer(target, 40, 1);
    cancel_on = sent(traffic.cancel(BUYER, resting_id, target), 0);
    mass_on = sent(traffic.mass_cancel(THIRD, 0, THIRD), 2);
    wait_sent();
    finish_check("phase_lane_single");

    foreach (rejected[i]) expect_answer(rejected[i], RPT_REJECT, reasons[i], $sformatf("message %0d on lane 2", i));
    expect_answer(open_other, RPT_CONTROL_ACK, 0, "open of an instrument on an enabled lane");
    expect_answer(ioc, RPT_REJECT, R_PHASE, "IOC after the lane is enabled again");
    expect_rested(crossing_add, "crossing add after the lane is enabled again");
    expect_answer(open_target, RPT_CONTROL_ACK, 0, "open after the lane is enabled again");
    expect_answer(open_neighbour, RPT_CONTROL_ACK, 0, "open of the neighbour");
    expect_answer(cancel_on, RPT_CANCELLED, C_REQUESTED, "cancel of the order kept on lane 2");
    expect_answer(mass_off, RPT_MASS_ACK, 0, "mass cancel with lane 2 off");
    expect_answer(mass_on, RPT_MASS_ACK, 0, "mass cancel with lane 2 on");
    expect_true(cancels_of(seq_of(mass_off), 3) == 1 && cancels_of(seq_of(mass_off), -1) == 1,
                "mass cancel with lane 2 off leaves its order");
    expect_true(cancels_of(seq_of(mass_on), target) == 1 && cancels_of(seq_of(mass_on), -1) == 1,
                "mass cancel with lane 2 on takes it");
    expect_true(updates_seen(MD_PHASE, target, disabled_from, enabled_from - 1) == 0 &&
                updates_seen(MD_REFERENCE, target) == 0 && updates_seen(MD_PHASE, neighbour, 0, enabled_from - 1) == 0,
                "no phase or reference update on the disabled lane");
    expect_true(updates_seen(MD_PHASE, target) == 1 && updates_seen(MD_PHASE, neighbour) == 1,
                "one phase update each once enabled");
    expect_true(updates_seen(MD_AUCTION, -1, disabled_from, enabled_from - 1, 1) == 1, "only the other lane uncrossed");

    // Bids 10 at 60, 5 at 30 and 1 at 10, offers 10 at 40 and 6 at 30.
    // Volume 10 on 40 to 60 with imbalance 6, so the untouched reference
    // (level 128) picks 60, and the rejected one (level 44) would pick 44.
    expect_auction(target, seq_of(open_target), 60, 10, 6, 1);
    expect_auction(neighbour, seq_of(open_neighbour), 100, 8, 0, 0);
    expect_auction(other, seq_of(open_other), 120, 5, 5, 0);
    expect_true(crossed_seen() == 0, "no book crossed in OPEN at the market-data port");
  endtask

  // --------------------------------------------------------------------------
  // All-instruments open with a lane that holds a crossed call book disabled
  // --------------------------------------------------------------------------
  task phase_lane_open_all();
    int off = 1;
    logic [47:0] open_all, reopen_all, ioc, crossing_add, late_add;
    logic [63:0] disabled_from, enabled_from;

    env.standard_tables(8, 16, PHASE_PREOPEN);
    begin_test(60, 8, 16, 0);
    expect_true(env.config_.num_lanes == 4, "test built with four lanes");
    start_lanes();
    traffic.gap_max_ns = 10;

    // Crossed call books on instruments 0 to 7, every lane
    for (int i = 0; i < 8; i++)
      if (i != off) begin
        bid(i, 130, 10 + i);
        offer(i, 125, 8);
        offer(i, 128, 3, 0, THIRD);
      end
    bid(off, 130, 20);
    offer(off, 120, 12);
    bid(off, 118, 5, 0, THIRD);

    // Lane 1 off, every other lane opens
    change_lanes(4'b1101);
    disabled_from = segment_seq[$];
    open_all = sent(traffic.control(0, ACTION_PHASE, 0, 1, PHASE_OPEN), 0);
    for (int i = 0; i < 8; i++) offer(i, 100, 2);
    bid(off + 4, 200, 4);
    late_add = sent(traffic.add(BUYER, off, 0, traffic.base(off) + 126, 4), 0);

    // Lane 1 on again, still in PREOPEN, then a second all-instruments open
    change_lanes(4'b1111);
    enabled_from = segment_seq[$];
    ioc = sent(traffic.add(THIRD, off, 1, traffic.base(off) + 100, 4, TIF_IOC), 2);
    crossing_add = sent(traffic.add(SELLER, off, 1, traffic.base(off) + 100, 4), 1);
    reopen_all = sent(traffic.control(256, ACTION_PHASE, 0, 1, PHASE_OPEN), 1);
    offer(off, 110, 30);
    bid(off + 4, 131, 1);
    wait_sent();
    finish_check("phase_lane_open_all");

    expect_answer(open_all, RPT_CONTROL_ACK, 0, "all-instruments open with lane 1 off");
    expect_answer(late_add, RPT_REJECT, R_LANE_DISABLED, "add on lane 1 while off");
    expect_answer(ioc, RPT_REJECT, R_PHASE, "IOC on lane 1 after it is enabled again");
    expect_rested(crossing_add, "crossing add on lane 1 after it is enabled again");
    expect_answer(reopen_all, RPT_CONTROL_ACK, 0, "second all-instruments open");

    // First open: 12 of 16 instruments change, 6 crossed books and 6 empty
    expect_true(updates_seen(MD_PHASE, -1, disabled_from, enabled_from - 1) == 12,
                $sformatf("%0d phase updates with lane 1 off, 12 expected",
                          updates_seen(MD_PHASE, -1, disabled_from, enabled_from - 1)));
    for (int i = off; i < 16; i += 4)
      expect_true(updates_seen(MD_PHASE, i, 0, enabled_from - 1) == 0 &&
                  updates_seen(MD_AUCTION, i, 0, enabled_from - 1) == 0,
                  $sformatf("instrument %0d on the disabled lane untouched", i));
    expect_true(updates_seen(MD_AUCTION, -1, disabled_from, enabled_from - 1, 1) == 6 &&
                updates_seen(MD_AUCTION, -1, disabled_from, enabled_from - 1, 0) == 6,
                "six uncrosses with volume and six without");

    // Second open: only lane 1 changes, two crossed books and two empty
    expect_true(updates_seen(MD_PHASE, -1, enabled_from) == 4, $sformatf("%0d phase updates at the second open, 4 expected",
                                                                    updates_seen(MD_PHASE, -1, enabled_from)));
    expect_true(updates_seen(MD_AUCTION, -1, enabled_from, '1, 1) == 2 &&
                updates_seen(MD_AUCTION, -1, enabled_from, '1, 0) == 2,
                "two uncrosses with volume and two without at the second open");

    // Bids 20 at 130 and 5 at 118, offers 12 at 120 and 4 at 100. Volume 16
    // on 120 to 130 with imbalance 4, reference at level 128.
    expect_auction(off, seq_of(reopen_all), 128, 16, 4, 0);
    expect_true(crossed_seen() == 0, "no book crossed in OPEN at the market-data port");
  endtask

  // --------------------------------------------------------------------------
  // Instrument on a lane that the build does not have
  // --------------------------------------------------------------------------
  task phase_lane_absent();
    int absent = 20;
    logic [47:0] rejected[$];
    logic [47:0] open_all;
    env.standard_tables(8, 16, PHASE_PREOPEN);
    env.config_.add_instrument(absent, 2, 0, 90000, 90128, PHASE_PREOPEN);
    begin_test(60, 8, 16, 0);
    expect_true(env.config_.num_lanes == 1, "test built with one lane");
    start_lanes();
    traffic.gap_max_ns = 10;

    bid(0, 130, 10);
    offer(0, 125, 8);
    rejected.push_back(sent(traffic.control(0, ACTION_PHASE, absent, 0, PHASE_OPEN), 0));
    rejected.push_back(sent(traffic.control(0, ACTION_REFERENCE, absent, 0, 0, 90100), 0));
    rejected.push_back(sent(traffic.add(BUYER, absent, 0, 90100, 5), 0));
    open_all = sent(traffic.control(0, ACTION_PHASE, 0, 1, PHASE_OPEN), 0);
    offer(0, 120, 5);
    rejected.push_back(sent(traffic.add(SELLER, absent, 1, 90100, 5), 1));
    rejected.push_back(sent(traffic.control(0, ACTION_PHASE, absent, 0, PHASE_HALTED), 0));
    wait_sent();
    finish_check("phase_lane_absent");

    foreach (rejected[i])
      expect_answer(rejected[i], RPT_REJECT, R_LANE_DISABLED, $sformatf("message %0d on the absent lane", i));
    expect_answer(open_all, RPT_CONTROL_ACK, 0, "all-instruments open");
    expect_true(updates_seen(MD_PHASE, -1) == 16 && updates_seen(MD_PHASE, absent) == 0,
                $sformatf("%0d phase updates, 16 expected, none for the absent lane", updates_seen(MD_PHASE, -1)));
    expect_true(updates_seen(MD_AUCTION, -1, 0, '1, 1) == 1 && updates_seen(MD_AUCTION, -1, 0, '1, 0) == 15 &&
                updates_seen(MD_REFERENCE, -1) == 0, "uncrosses of the present lane only");
    expect_true(crossed_seen() == 0, "no book crossed in OPEN at the market-data port");
  endtask

  // --------------------------------------------------------------------------
  // Random traffic with phase changes, lanes switched between segments
  // --------------------------------------------------------------------------
  task phase_lane_random();
    int messages = 3000;
    int segments = 6;
    int all_lanes = (1 << env.config_.num_lanes) - 1;
    int with_lane_off = 0;
    hsm_tb_random draw = new(seed ^ 64'h1A4E);
    void'($value$plusargs("MESSAGES=%d", messages));
    void'($value$plusargs("SEGMENTS=%d", segments));
    begin_test(300);
    start_lanes();
    traffic.phase_percent = 6;
    traffic.skew_max_ns = 150;
    env.report_monitor.ready_percent = 80;
    env.md_monitor.ready_percent = 80;
    env.dram.aw_ready_percent = 80;
    env.dram.w_ready_percent = 85;
    env.dram.b_delay_max = 30;

    for (int segment = 0; segment < segments; segment++) begin
      if (segment > 0) begin
        // Every other segment runs with at least one lane off
        bit [MAX_LANES-1:0] mask = MAX_LANES'(draw.below(all_lanes + 1));
        if (segment % 2 == 1 && mask == MAX_LANES'(all_lanes)) mask[draw.below(env.config_.num_lanes)] = 0;
        change_lanes(mask);
        if (mask != MAX_LANES'(all_lanes)) with_lane_off++;
        $display("phase_lane_random: segment %0d from seq %0d, LANE_ENABLE %04b", segment, segment_seq[$], mask);
      end
      // Open with the new enables, a random change halfway, and a call
      // period at the end, so that the next segment opens crossed books
      traffic.send(traffic.control(0, ACTION_PHASE, 0, 1, PHASE_OPEN), 0);
      for (int i = 0; i < messages / segments; i++) begin
        traffic.random_message();
        if (i % 64 == 63) traffic.heartbeats_all();
        if (i % 256 == 255) wait_sent();
        if (i == messages / segments / 2) traffic.send(traffic.control(0, ACTION_PHASE, 0, 1, draw.below(4)), 0);
        if (i == messages / segments * 3 / 4) traffic.send(traffic.control(0, ACTION_PHASE, 0, 1, PHASE_PREOPEN), 0);
      end
    end
    traffic.heartbeats_all();
    wait_sent();
    finish_check("phase_lane_random");
    $display("phase_lane_random: %0d uncrosses, %0d with volume, %0d LANE_DISABLED, %0d segments with a lane off",
             env.book.uncross_count, auction_count(1), env.book.reject_count[R_LANE_DISABLED], with_lane_off);
    expect_true(env.config_.num_lanes > 1, "test built with several lanes");
    expect_true(with_lane_off >= segments / 2, "segments with a lane off");
    expect_true(env.book.reject_count[R_LANE_DISABLED] > 0, "messages to disabled lanes");
    expect_true(auction_count(1) > 0, "uncrosses with volume");
    expect_true(crossed_seen() == 0, "no book crossed in OPEN at the market-data port");
  endtask

  // --------------------------------------------------------------------------
  // Dispatch
  // --------------------------------------------------------------------------
  virtual task run(string name);
    case (name)
      "kill_session":          kill_session();
      "kill_queued":           kill_queued();
      "kill_mass_adjacent":    kill_mass_adjacent();
      "kill_empty":            kill_empty();
      "kill_rejected":         kill_rejected();
      "kill_pending":          kill_pending();
      "kill_reenable":         kill_reenable();
      "kill_first_cycle":      kill_first_cycle();
      "review_kill_watermark": review_kill_watermark();
      "throttle_edges":        throttle_edges();
      "throttle_random":       throttle_random();
      "counters":              counters();
      "activity_stall":        activity_stall();
      "kill_full":             full_store(0);
      "mass_full":             full_store(1);
      "phase_lane_single":     phase_lane_single();
      "phase_lane_open_all":   phase_lane_open_all();
      "phase_lane_random":     phase_lane_random();
      "phase_lane_absent":     phase_lane_absent();
      default: super.run(name);
    endcase
  endtask
endclass
