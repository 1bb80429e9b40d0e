// ============================================================================
// hsm_tb_pair_tests.svh : tests of two engines joined by the mirror link
// ============================================================================

class hsm_tb_pair_tests extends hsm_tb_pair_base;

  // Verdicts of the new primary's messages, from the continued model
  int killed_after;
  int throttled_after;
  int behind_after;
  int kill_targets[$];

  function new(hsm_tb_env primary, hsm_tb_env standby, hsm_tb_pair_link link, hsm_tb_pair_link back_link,
               bit [63:0] seed);
    super.new(primary, standby, link, back_link, seed);
  endfunction

  // ==========================================================================
  // Helpers
  // ==========================================================================
  function int plusarg_int(string name, int value);
    void'($value$plusargs({name, "=%d"}, value));
    return value;
  endfunction

  // Report and market-data readies of both engines
  function void outputs_ready(int percent);
    env.report_monitor.ready_percent = percent;
    env.md_monitor.ready_percent = percent;
    standby.report_monitor.ready_percent = percent;
    standby.md_monitor.ready_percent = percent;
  endfunction

  // Link, outputs and journal with random stalls and delays
  function void rough_link(int ready = 80);
    link.out_ready_percent = 70;
    link.in_valid_percent = 80;
    link.delay_max = 20;
    link.published_delay_max = 50;
    outputs_ready(ready);
    env.dram.aw_ready_percent = 80;
    env.dram.w_ready_percent = 85;
    env.dram.b_delay_max = 30;
    standby.dram.aw_ready_percent = 85;
    standby.dram.w_ready_percent = 80;
    standby.dram.b_delay_max = 30;
  endfunction

  function void smooth_link();
    link.out_ready_percent = 100;
    link.in_valid_percent = 100;
    link.delay_max = 0;
    link.published_delay_max = 0;
    outputs_ready(100);
  endfunction

  // Strip tables with throttled sessions, spreads trading
  // +MIRROR_OFF runs the same stream with both engines OFF, to tell a fault
  // of the mirror from one of the engine
  task begin_strips(bit quiet_on, int interval, int idle = 64, int window = 300);
    bit off = $test$plusargs("MIRROR_OFF");
    env.strip_tables();
    throttle_sessions(30);
    begin_pair(window, quiet_on, interval, idle, off ? MODE_OFF : MODE_STANDBY, off ? MODE_OFF : MODE_PRIMARY, 0);
    traffic.spread_mix = 1;
    if (traffic.phase_percent == 0) traffic.phase_percent = 2;
    traffic.skew_max_ns = 150;
    open_strip();
  endtask

  task expect_refused(hsm_tb_env engine, int address, logic [31:0] value, string what);
    logic [31:0] value_before, value_after, unused;
    bit slverr;
    engine.apb.read(address, value_before);
    engine.apb.access(1, address, value, unused, slverr);
    engine.apb.read(address, value_after);
    expect_true(slverr === 1'b1, $sformatf("%s: write of %08h to %03h refused with PSLVERR", what, value, address));
    expect_true(value_after == value_before, $sformatf("%s: %03h kept %08h (reads %08h)", what, address, value_before, value_after));
  endtask

  task expect_taken(hsm_tb_env engine, int address, logic [31:0] value, logic [31:0] reads, string what);
    logic [31:0] value_after, unused;
    bit slverr;
    engine.apb.access(1, address, value, unused, slverr);
    engine.apb.read(address, value_after);
    expect_true(slverr === 1'b0, $sformatf("%s: write of %08h to %03h taken", what, value, address));
    expect_true(value_after == reads, $sformatf("%s: %03h reads %08h, expected %08h", what, address, value_after, reads));
  endtask

  // The primary stops: its ports take nothing more and its outputs stay held
  task freeze_primary(bit hold_outputs);
    foreach (env.ports[p]) env.ports[p].enabled = 0;
    if (hold_outputs) begin
      env.report_monitor.ready_percent = 0;
      env.md_monitor.ready_percent = 0;
    end
  endtask

  task reset_primary_now();
    foreach (env.ports[p]) env.ports[p].enabled = 0;
    env.sys.drive_cb.rst_n <= 1'b0;
    @(env.sys.monitor_cb);
  endtask

  // Verdicts of the messages handed to the new primary
  function void count_new_verdicts(int old_count);
    killed_after = 0;
    throttled_after = 0;
    behind_after = 0;
    for (int i = old_count; i < env.sequencer.queued.size(); i++) begin
      int verdict = env.sequencer.queued[i].verdict;
      killed_after += verdict == R_SESSION_KILLED;
      throttled_after += verdict == R_THROTTLED;
      behind_after += verdict == R_TS_BEHIND;
    end
  endfunction

  task wait_records(int records, longint limit = 500_000);
    longint start = env.sys.monitor_cb.cycle;
    while (link.records_taken <= records && env.sys.monitor_cb.cycle - start < limit) @(env.sys.monitor_cb);
    expect_true(link.records_taken > records, $sformatf("%0d records on the link", records));
  endtask

  // Stimulus for the new primary: bursts on throttled sessions, killed
  // sessions, timestamps below the frontier and late arrivals
  task new_primary_traffic(int messages, logic [63:0] behind_ts);
    traffic.beyond_percent = 3;
    traffic.beyond_extra_ns = 200;
    for (int p = 0; p < PORTS; p += 3) begin
      msg_t msg = traffic.add(p * 256 + 1, 8 * (p % 8), 0, traffic.base(8 * (p % 8)) + 100, 1);
      msg.timestamp = behind_ts;
      traffic.send(msg, p, 0, 1);
    end
    foreach (kill_targets[i]) traffic.send(traffic.add(kill_targets[i], 3, 1, traffic.base(3) + 140, 2),
                                           kill_targets[i] / 256);
    for (int i = 0; i < messages; i++) begin
      if (i % 50 == 10 && throttled_list.size() > 0) begin
        int session = throttled_list[(i / 50) % throttled_list.size()];
        repeat (8) traffic.send(traffic.add(session, 1, 0, traffic.base(1) + 60, 1, TIF_IOC), session / 256);
      end
      traffic.random_message();
      if (i % 64 == 63) traffic.heartbeats_all();
      if (i % 256 == 255) wait_sent();
    end
    traffic.heartbeats_all();
    wait_sent();
  endtask

  // Frontier of the records the standby took, from the model of the old
  // primary's handshakes
  function logic [63:0] mirrored_frontier();
    logic [255:0] mirrored[$];
    logic [63:0] frontier_ts = '0;
    foreach (link.delivered[i]) if (beat_kind(link.delivered[i].user) == LINK_RECORD) mirrored.push_back(link.delivered[i].data);
    env.sequencer.reset(1);
    foreach (env.ports[p]) env.sequencer.replay_port(p, env.ports[p].log, mirrored);
    foreach (mirrored[n]) begin
      int index = record_index(env.sequencer, mirrored[n], n);
      if (index >= 0 && env.sequencer.queued[index].key_ts > frontier_ts) frontier_ts = env.sequencer.queued[index].key_ts;
    end
    env.sequencer.errors = 0;
    return frontier_ts;
  endfunction

  // ==========================================================================
  // OFF: mirror in discards, mirror out silent, published counts kept
  // ==========================================================================
  task mirror_off();
    mirror_view_t primary_view, standby_view;
    int injected = 0;
    begin_pair(300, 0, 8, 64, MODE_OFF, MODE_OFF);
    rough_link();

    // Beats of every kind, with the standby running and stopped
    for (int i = 0; i < 24; i++) begin
      link.inject({traffic.random.next(), traffic.random.next(), traffic.random.next(), traffic.random.next()},
                  83'({traffic.random.next(), traffic.random.next()}));
      injected++;
    end
    env.wait_cycles(200);
    standby.apb.write(REG_CTRL, 0);
    for (int i = 0; i < 16; i++) begin
      link.inject({4{traffic.random.next()}}, 83'(i % 4));
      injected++;
    end
    env.wait_cycles(200);
    standby.apb.write(REG_CTRL, 1);

    for (int i = 0; i < 600; i++) begin
      traffic.random_message();
      if (i % 64 == 63) traffic.heartbeats_all();
    end
    traffic.heartbeats_all();
    wait_sent();
    finish_check("mirror_off");
    wait_link_idle();
    read_mirror(env, primary_view);
    read_mirror(standby, standby_view);
    $display("mirror_off: primary %s", view_text(primary_view));
    $display("mirror_off: standby %s", view_text(standby_view));
    expect_true(link.delivered.size() == injected, $sformatf("OFF engine took all %0d beats (%0d)", injected,
                                                             link.delivered.size()));
    expect_true(standby_view.discarded == 64'(injected), $sformatf("CNT_MIR_DISCARDED %0d, %0d beats sent",
                                                                   standby_view.discarded, injected));
    expect_true(standby_view.status == 0 && standby_view.records == 0 && standby_view.intervals == 0 &&
                standby_view.compared == 0, "OFF standby: no status, no record, no interval");
    expect_true(link.taken.size() == 0 && back_link.taken.size() == 0, "mirror out silent in OFF");
    expect_true(primary_view.status == 32'(1 << ST_STARTED), $sformatf("primary MIRROR_STATUS %03h, STARTED only",
                                                                       primary_view.status));
    expect_true(primary_view.records == 0 && primary_view.intervals == 0 && primary_view.discarded == 0,
                "OFF primary counts no mirror record or interval");
    expect_true(primary_view.ctrl == MIRROR_CTRL_RESET && primary_view.idle == MIRROR_IDLE_RESET,
                "MIRROR_CTRL and MIRROR_IDLE at their reset values");
    expect_true(link.published_seen[63:0] == 64'(env.report_monitor.beats.size()) &&
                link.published_seen[127:64] == 64'(env.md_monitor.beats.size()),
                $sformatf("published counts in OFF %0d, %0d; ports took %0d, %0d", link.published_seen[63:0],
                          link.published_seen[127:64], env.report_monitor.beats.size(), env.md_monitor.beats.size()));
    failures += link.errors + back_link.errors;
  endtask

  // ==========================================================================
  // Refused writes of the mode rules
  // ==========================================================================
  task refused_writes();
    mirror_view_t view;
    logic [31:0] value;
    env.config_.hold_window = 300;
    env.standard_tables();
    reset_pair();
    fork
      env.configure(0);
      standby.configure(0);
    join

    // Reset values
    read_mirror(env, view);
    expect_true(view.ctrl == MIRROR_CTRL_RESET && view.idle == MIRROR_IDLE_RESET && view.status == 0 &&
                view.records == 0 && view.intervals == 0 && view.compared == 0 && view.discarded == 0 &&
                view.dropped == 0 && view.fail_interval == 0 && view.fail_first == 0 && view.fail_last == 0 &&
                view.last_compared == 0, {"reset values: ", view_text(view)});

    // Stopped, before any message
    expect_refused(env, REG_MIRROR_CTRL, mirror_ctrl(3, 0, 8), "MODE 3");
    expect_refused(env, REG_MIRROR_CTRL, mirror_ctrl(MODE_PRIMARY, 0, 1), "INTERVAL 1");
    expect_refused(env, REG_MIRROR_CTRL, mirror_ctrl(MODE_PRIMARY, 0, 17), "INTERVAL 17");
    expect_refused(env, REG_MIRROR_CTRL, mirror_ctrl(MODE_OFF, 0, 0), "INTERVAL 0");
    expect_refused(env, REG_MIRROR_CTRL, mirror_ctrl(MODE_STANDBY, 0, 31), "INTERVAL 31");
    for (int idle = 0; idle < 3; idle++) expect_refused(env, REG_MIRROR_IDLE, idle, $sformatf("MIRROR_IDLE %0d", idle));
    expect_taken(env, REG_MIRROR_IDLE, 3, 3, "MIRROR_IDLE 3");
    expect_taken(env, REG_MIRROR_CTRL, mirror_ctrl(MODE_PRIMARY, 0, 2), mirror_ctrl(MODE_PRIMARY, 0, 2),
                 "OFF to PRIMARY before the first message");
    expect_refused(env, REG_MIRROR_CTRL, mirror_ctrl(MODE_STANDBY, 0, 2), "PRIMARY to STANDBY");
    expect_refused(env, REG_MIRROR_CTRL, mirror_ctrl(MODE_OFF, 0, 2) | 32'h0000_0003, "PRIMARY to MODE 3");
    expect_taken(env, REG_MIRROR_CTRL, mirror_ctrl(MODE_PRIMARY, 0, 4), mirror_ctrl(MODE_PRIMARY, 0, 4),
                 "PRIMARY with a new INTERVAL while stopped");
    expect_taken(standby, REG_MIRROR_CTRL, mirror_ctrl(MODE_STANDBY, 1, 4), mirror_ctrl(MODE_STANDBY, 1, 4),
                 "OFF to STANDBY before the first message");
    expect_refused(standby, REG_MIRROR_CTRL, mirror_ctrl(MODE_PRIMARY, 0, 4) | 32'h0000_0002, "STANDBY to MODE 3");
    interval_log2 = 4;
    quiet = 1;

    // Running
    standby.apb.write(REG_CTRL, 1);
    env.apb.write(REG_CTRL, 1);
    expect_refused(env, REG_MIRROR_IDLE, 100, "MIRROR_IDLE while running");
    expect_refused(env, REG_MIRROR_CTRL, mirror_ctrl(MODE_PRIMARY, 0, 4), "PRIMARY again while running");
    expect_refused(env, REG_MIRROR_CTRL, mirror_ctrl(MODE_PRIMARY, 0, 6), "INTERVAL while running");
    expect_refused(standby, REG_MIRROR_CTRL, mirror_ctrl(MODE_PRIMARY, 0, 4), "failover while RUN is high");
    expect_refused(standby, REG_MIRROR_CTRL, mirror_ctrl(MODE_OFF, 0, 4), "STANDBY to OFF while RUN is high");
    expect_refused(standby, REG_MIRROR_CTRL, mirror_ctrl(MODE_STANDBY, 0, 4), "QUIET change while running");
    standby.apb.write(REG_KILL_SESSION, 3 * 256 + 2, 1);
    expect_refused(standby, REG_MIRROR_IDLE, 5, "standby MIRROR_IDLE while running");

    // Traffic, so that STARTED sets on both
    traffic.restart(now_ns() + 300, seed, seed ^ 64'hA5A5);
    for (int i = 0; i < 200; i++) traffic.random_message();
    traffic.heartbeats_all();
    wait_sent();
    env.drain();
    wait_link_idle();
    env.apb.read(REG_MIRROR_STATUS, value);
    expect_true(value[ST_STARTED] == 1, "primary STARTED after traffic");
    standby.apb.read(REG_MIRROR_STATUS, value);
    expect_true(value[ST_STARTED] == 1, "standby STARTED after records");

    // The refused kill had no effect
    standby.apb.write(REG_SESS_INDEX, 3 * 256 + 2);
    standby.apb.write(REG_SESS_CMD, 1);
    standby.apb.read(REG_SESS_FLAGS, value);
    expect_true(value[2] == 1'b0, $sformatf("refused KILL_SESSION left session %0h live (flags %03b)", 3 * 256 + 2,
                                            value[2:0]));

    // Detach is taken at any time and changes MODE alone
    expect_taken(env, REG_MIRROR_CTRL, mirror_ctrl(MODE_OFF, 0, 4), mirror_ctrl(MODE_OFF, 0, 4), "detach while running");
    env.apb.write(REG_CTRL, 0);
    wait_idle();
    expect_refused(env, REG_MIRROR_CTRL, mirror_ctrl(MODE_PRIMARY, 0, 4), "OFF to PRIMARY after traffic");
    expect_refused(env, REG_MIRROR_CTRL, mirror_ctrl(MODE_STANDBY, 0, 4), "OFF to STANDBY after traffic");
    expect_taken(env, REG_MIRROR_CTRL, mirror_ctrl(MODE_OFF, 0, 9), mirror_ctrl(MODE_OFF, 0, 9),
                 "OFF with a new INTERVAL while stopped");
    expect_refused(env, REG_MIRROR_CTRL, mirror_ctrl(MODE_OFF, 0, 9) | 32'h3, "OFF to MODE 3");

    // Failover needs RUN low, then takes PRIMARY with QUIET cleared
    standby.apb.write(REG_CTRL, 0);
    for (int i = 0; i < 100; i++) begin
      standby.apb.read(REG_MIRROR_STATUS, value);
      if (!value[ST_IN_FLIGHT]) break;
    end
    expect_refused(standby, REG_MIRROR_CTRL, mirror_ctrl(3, 0, 4), "STANDBY to MODE 3 while stopped");
    expect_taken(standby, REG_MIRROR_CTRL, mirror_ctrl(MODE_PRIMARY, 1, 4), mirror_ctrl(MODE_PRIMARY, 0, 4),
                 "failover with RUN low");
    wait_standby_idle();
    expect_refused(standby, REG_MIRROR_CTRL, mirror_ctrl(MODE_STANDBY, 0, 4), "PRIMARY to STANDBY after failover");
    expect_refused(standby, REG_MIRROR_IDLE, 2, "MIRROR_IDLE 2 while stopped");
    standby.apb.write(REG_KILL_SESSION, 3 * 256 + 2, 0);
    failures += link.errors + back_link.errors;
  endtask

  // ==========================================================================
  // Random continuous matching on the pair
  // ==========================================================================
  task pair_random();
    int messages = plusarg_int("MESSAGES", 2000);
    int interval = plusarg_int("INTERVAL", 4);
    bit quiet_on = plusarg_int("QUIET", 0) != 0;
    begin_strips(quiet_on, interval);
    rough_link();
    pair_stream(messages, 1, 2);
    finish_pair("pair_random");
    expect_true(env.book.fill_count > messages / 50, "fills present");
    expect_true(env.book.implied_fill_count > 0, "implied fills present");
    expect_true(env.book.reject_count[R_THROTTLED] > 0, "throttle rejections present");
    expect_true(env.book.reject_count[R_SESSION_KILLED] > 0, "killed sessions present");
  endtask

  // ==========================================================================
  // Replay: equal outputs under other link stalls, delays and jitter
  // ==========================================================================
  task pair_run(int messages, int variant, longint start_tod, ref logic [255:0] streams[6][$]);
    set_tod_offset(start_tod - ((env.sys.cycle + 1) * 5) / 3);
    env.strip_tables();
    begin_pair(400, 0, 3, 40, MODE_STANDBY, MODE_PRIMARY, 0);
    if (variant == 0) smooth_link();
    else rough_link(55);
    link.delay_max = variant == 0 ? 0 : 60;
    traffic.restart(start_tod + 40000, seed, seed ^ (variant + 1));
    traffic.spread_mix = 1;
    traffic.phase_percent = 2;
    traffic.skew_max_ns = 250;
    open_strip();
    pair_stream(messages, 1, 0, 200);
    finish_pair("pair_replay run");
    streams[0] = env.report_monitor.beats;
    streams[1] = env.md_monitor.beats;
    env.journal.stream(streams[2]);
    streams[3] = standby.report_monitor.beats;
    streams[4] = standby.md_monitor.beats;
    standby.journal.stream(streams[5]);
  endtask

  task pair_replay();
    logic [255:0] runs[2][6][$];
    string names[6] = '{"primary reports", "primary market data", "primary journal", "standby reports",
                        "standby market data", "standby journal"};
    int messages = plusarg_int("MESSAGES", 1200);
    longint start_tod = now_ns() + 1000;
    env.config_.hold_window = 400;
    pair_run(messages, 0, start_tod, runs[0]);
    pair_run(messages, 1, start_tod, runs[1]);
    for (int k = 0; k < 6; k++)
      expect_true(runs[0][k].size() > 0 && runs[0][k] == runs[1][k],
                  $sformatf("%s identical (%0d, %0d beats)", names[k], runs[0][k].size(), runs[1][k].size()));
  endtask

  // ==========================================================================
  // Interval sizes
  // ==========================================================================
  task pair_interval(int interval);
    int messages = plusarg_int("MESSAGES", 1500);
    int full = 0;
    begin_strips(0, interval, interval == 16 ? 200 : 64);
    rough_link();
    for (int part = 0; part < 4; part++) begin
      pair_stream(messages / 4, 1, 0);
      env.wait_cycles(interval == 16 ? 600 : 50);
    end
    finish_pair($sformatf("pair_interval_%0d", interval));
    foreach (intervals_seen[i]) full += intervals_seen[i].records == (1 << interval);
    $display("pair_interval_%0d: %0d intervals, %0d closed by count", interval, intervals_seen.size(), full);
    if (interval == 2) expect_true(full > intervals_seen.size() / 2, "most intervals closed by count");
    else expect_true(intervals_seen.size() >= 4, "idle closes between the parts");
  endtask

  // ==========================================================================
  // Idle close, also after the merger has finished the interval
  // ==========================================================================
  task pair_idle_close();
    int sizes[$];
    smooth_link();

    // A long MIRROR_IDLE: each lone message has left the merger long before
    // its interval closes
    begin_pair(60, 0, 8, 2000);
    smooth_link();
    for (int k = 0; k < 3; k++) begin
      traffic.send(traffic.add(k * 256 + 1, k, 0, traffic.base(k) + 100, 5), k);
      traffic.heartbeats_all();
      wait_sent();
      env.wait_cycles(3000);
    end
    finish_pair("pair_idle_close late");
    foreach (intervals_seen[i]) sizes.push_back(intervals_seen[i].records);
    expect_true(intervals_seen.size() == 3, $sformatf("three intervals of one record (%p)", sizes));

    // MIRROR_IDLE 3 with the outputs held: closes arrive before the merger
    // is done
    begin_pair(60, 0, 8, 3);
    outputs_ready(20);
    for (int i = 0; i < 300; i++) begin
      traffic.random_message();
      if (i % 10 == 9) begin
        wait_sent();
        env.wait_cycles(traffic.timing.range(0, 12));
      end
    end
    traffic.heartbeats_all();
    wait_sent();
    finish_pair("pair_idle_close early");
    expect_true(intervals_seen.size() > 20, $sformatf("many idle closes (%0d)", intervals_seen.size()));
  endtask

  // ==========================================================================
  // Full queues: received digests and boundaries
  // ==========================================================================
  task pair_queue_full();
    int held_at;
    begin_strips(0, 2, 3);
    smooth_link();

    // Standby outputs held: its merger stops, so boundaries and received
    // digests pile up in front of mirror in. Cancels of unknown orders give
    // one report each, and spaced beyond MIRROR_IDLE each closes an interval
    // of its own, so the queues fill before the standby's pipeline does.
    standby.report_monitor.ready_percent = 0;
    standby.md_monitor.ready_percent = 0;
    traffic.gap_max_ns = 60;
    for (int i = 0; i < 240; i++) begin
      int port = i % PORTS;
      traffic.send(traffic.cancel(port * 256 + 1, make_order_id(0, 0, 4000 - i, 0)), port);
    end
    traffic.heartbeats_all();
    wait_sent();
    env.wait_cycles(4000);
    traffic.gap_max_ns = 12;
    $display("pair_queue_full: mirror in waited %0d cycles on records, %0d on boundaries, %0d on digests",
             link.in_stall[LINK_RECORD], link.in_stall[LINK_BOUNDARY], link.in_stall[LINK_DIGEST]);
    expect_true(link.in_stall[LINK_BOUNDARY] + link.in_stall[LINK_DIGEST] > 0,
                "mirror in stalled at a boundary or a digest (standby queues full)");
    expect_true(link.full_cycles > 0, "the stall reached the primary's mirror out");
    standby.report_monitor.ready_percent = 60;
    standby.md_monitor.ready_percent = 60;

    // Primary outputs held: its own boundary queue fills and releases wait
    env.wait_cycles(3000);
    env.report_monitor.ready_percent = 0;
    env.md_monitor.ready_percent = 0;
    env.wait_cycles(200);
    held_at = link.records_taken;
    pair_stream(300, 1, 0);
    env.wait_cycles(3000);
    $display("pair_queue_full: %0d records released with the primary's outputs held", link.records_taken - held_at);
    expect_true(link.records_taken - held_at <= 64, "primary releases stopped by its boundary queue");
    env.report_monitor.ready_percent = 70;
    env.md_monitor.ready_percent = 70;
    finish_pair("pair_queue_full");
  endtask

  // ==========================================================================
  // One flipped bit: a mismatch in exactly that interval
  // ==========================================================================
  task pair_flip_bit();
    logic [255:0] primary_records[$];
    logic [255:0] standby_records[$];
    mirror_view_t view;
    int flipped = plusarg_int("FLIP_RECORD", 37);
    int target = -1;
    logic [63:0] seq;
    begin_pair(300, 0, 3, 64);
    rough_link();
    link.flip_record = flipped;
    link.flip_bit = 208;
    for (int i = 0; i < 500; i++) begin
      traffic.random_message();
      if (i % 64 == 63) traffic.heartbeats_all();
    end
    traffic.heartbeats_all();
    wait_sent();
    env.drain();
    failures += env.check_all();
    wait_link_idle();
    standby.drain();
    standby.move_bursts();
    env.journal.stream(primary_records);
    standby.journal.stream(standby_records);
    check_link_stream(primary_records, env.report_monitor.beats, env.md_monitor.beats, 1, 1);
    seq = env.config_.seq_base + 64'(flipped);
    foreach (intervals_seen[k]) if (seq_within(seq, intervals_seen[k].first_seq, intervals_seen[k].last_seq)) target = k;

    // The standby differs only in that record and the reports of its message
    for (int n = 0; n < primary_records.size() && n < standby_records.size(); n++)
      expect_true((primary_records[n] == standby_records[n]) == (n != flipped),
                  $sformatf("standby journal record %0d differs exactly where the bit was flipped", n));
    expect_true(standby.report_monitor.beats.size() == env.report_monitor.beats.size(), "same number of reports");
    foreach (env.report_monitor.beats[i])
      if (i < standby.report_monitor.beats.size() && env.report_monitor.beats[i][127:64] != seq)
        expect_true(standby.report_monitor.beats[i] == env.report_monitor.beats[i],
                    $sformatf("report %0d of another message equal", i));
    read_mirror(standby, view);
    $display("pair_flip_bit: record %0d in interval %0d; standby %s", flipped, target, view_text(view));
    expect_true(target >= 0, "flipped record inside a closed interval");
    expect_true(view.status[ST_MISMATCH_RPT] == 1 && view.status[ST_LINK_ERROR] == 0, "report mismatch, no link error");
    expect_true(int'(view.fail_interval) == target, $sformatf("MIRROR_FAIL_INTERVAL %0d, expected %0d",
                                                              view.fail_interval, target));
    if (target >= 0)
      expect_true(view.fail_first == intervals_seen[target].first_seq &&
                  view.fail_last == intervals_seen[target].last_seq,
                  $sformatf("MIRROR_FAIL_FIRST/LAST %0d..%0d, expected %0d..%0d", view.fail_first, view.fail_last,
                            intervals_seen[target].first_seq, intervals_seen[target].last_seq));
    expect_true(view.compared == 64'(intervals_seen.size()), "every interval compared after the mismatch");
    failures += link.errors + back_link.errors;
  endtask

  // ==========================================================================
  // Link errors: the standby stops and drains the link
  // ==========================================================================
  task pair_link_error(int cause);
    mirror_view_t view;
    int error_beat = -1;
    int after;
    begin_pair(300, 0, 2, 64);
    rough_link();
    if (cause == CAUSE_UNKNOWN_KIND) link.zero_kind_beat = 40;
    else link.shift_boundary = 6;
    for (int i = 0; i < 800; i++) begin
      traffic.random_message();
      if (i % 64 == 63) traffic.heartbeats_all();
      if (i % 256 == 255) wait_sent();
    end
    traffic.heartbeats_all();
    wait_sent();
    finish_check("pair_link_error");
    wait_link_idle();
    standby.drain();

    // Beat that carried the fault
    begin
      int boundaries = 0;
      foreach (link.taken[i]) begin
        if (cause == CAUSE_UNKNOWN_KIND && i == 40) error_beat = i;
        if (cause == CAUSE_BOUNDARY_SEQ && beat_kind(link.taken[i].user) == LINK_BOUNDARY && boundaries++ == 6)
          error_beat = i;
      end
    end
    after = link.delivered.size() - error_beat - 1;
    read_mirror(standby, view);
    $display("pair_link_error: fault in beat %0d of %0d; standby %s", error_beat, link.delivered.size(), view_text(view));
    expect_true(error_beat >= 0, "fault beat sent");
    expect_true(view.status[ST_LINK_ERROR] == 1 && int'(view.status[3:1]) == cause,
                $sformatf("LINK_ERROR with cause %0d (status %03h)", cause, view.status));
    expect_true(link.delivered.size() == link.taken.size(), "standby drained the link");
    expect_true(view.discarded == 64'(after),
                $sformatf("CNT_MIR_DISCARDED %0d for %0d beats after the fault", view.discarded, after));
    expect_true(view.status[ST_IN_FLIGHT] == 0, "nothing in flight after the error");
    expect_true(standby.report_monitor.beats.size() <= env.report_monitor.beats.size(), "standby reports a prefix");
    foreach (standby.report_monitor.beats[i])
      if (i < env.report_monitor.beats.size() && standby.report_monitor.beats[i] != env.report_monitor.beats[i]) begin
        expect_true(0, $sformatf("standby report %0d equals the primary's", i));
        break;
      end
    failures += link.errors + back_link.errors;
  endtask

  // ==========================================================================
  // Failover with the primary's outputs held
  // ==========================================================================
  task failover_run(string name, bit quiet_on, bit hold_outputs, int messages_before, int messages_after, int apb_kills);
    logic [63:0] frontier_ts;
    mirror_view_t view;
    begin_strips(quiet_on, 3);
    rough_link();
    traffic.beyond_percent = 2;
    traffic.beyond_extra_ns = 300;
    kill_targets.delete();
    pair_stream(messages_before / 2, 2, apb_kills);
    for (int p = 0; p < PORTS; p++) for (int k = 4; k < 8; k++)
      if (traffic.shadow_sequencer.killed[p * 256 + k]) kill_targets.push_back(p * 256 + k);

    // Drain the first half before the hold. The opening walk keeps the
    // router busy for thousands of cycles while the ports queue that half,
    // and a hold then stops the merger inside the walk, so the APB kill
    // never leaves its port.
    if (hold_outputs) env.drain();

    read_mirror(env, view);
    begin
      int accepted = 0, waiting = 0;
      foreach (env.ports[p]) begin
        accepted += env.ports[p].log.size();
        waiting += env.ports[p].pending.size();
      end
      $display("%s: primary in mid-stream %s, %0d beats on the link, %0d reports and %0d updates published, %0d beats taken by the ports, %0d waiting",
               name, view_text(view), link.taken.size(), env.report_monitor.beats.size(), env.md_monitor.beats.size(),
               accepted, waiting);
    end

    // Outputs held in mid-stream, then the primary stops taking messages
    if (hold_outputs) begin
      env.report_monitor.ready_percent = 0;
      env.md_monitor.ready_percent = 0;
    end
    pair_stream(messages_before / 2, 2, 0);
    env.wait_cycles(3000);
    freeze_primary(hold_outputs);
    wait_link_idle(500);
    link.hold_out = 1;
    frontier_ts = mirrored_frontier();
    failover();
    read_mirror(standby, view);
    $display("%s: after failover %s", name, view_text(view));
    expect_true(view.status[ST_LINK_ERROR] == 0 && view.status[ST_MISMATCH_RPT] == 0 && view.status[ST_MISMATCH_MD] == 0,
                "no link error or mismatch before failover");
    expect_true(view.dropped == view.intervals - view.compared,
                $sformatf("own digests without partner dropped (%0d of %0d closed, %0d compared)", view.dropped,
                          view.intervals, view.compared));
    new_primary_traffic(messages_after, frontier_ts - 64'd3);
    standby.drain();
    check_failover(name, 1);
    count_new_verdicts(old_queued);
    $display("%s: new primary verdicts: %0d killed session, %0d throttled, %0d behind, %0d late", name, killed_after,
             throttled_after, behind_after, late_new);
    expect_true(throttled_after > 0, "throttle rejections on the new primary");
    expect_true(behind_after > 0, "timestamps below the frontier rejected on the new primary");
    if (kill_targets.size() > 0) expect_true(killed_after > 0, "killed sessions stay killed on the new primary");
    expect_true(env.book.fill_count > 0, "fills present");
    if (hold_outputs) begin
      check_held(name, "reports", env.report_monitor.beats, standby.report_monitor.beats, env.book.reports);
      check_held(name, "updates", env.md_monitor.beats, standby.md_monitor.beats, env.book.updates);
    end
  endtask

  // Beats of mirrored records that the old primary held at failover. Its
  // counts stood still from the hold on, so a QUIET standby consumed exactly
  // the beats below them and its first beat after failover is the next one.
  function void check_held(string name, string what, logic [255:0] old_beats[$], logic [255:0] new_beats[$],
                           logic [255:0] expected[$]);
    logic [63:0] gate = env.config_.seq_base + 64'(mirrored_records);
    int owed = 0;
    foreach (expected[i]) if (seq_earlier(expected[i][127:64], gate)) owed++;
    $display("%s: old primary published %0d of the %0d %s of mirrored records, held %0d", name, old_beats.size(),
             owed, what, owed - old_beats.size());
    expect_true(owed > old_beats.size(), $sformatf("%s: %s of mirrored records still held at failover", name, what));
    if (!quiet) return;
    expect_true(new_beats.size() > 0 && new_beats[0][63:0] == 64'(old_beats.size()),
                $sformatf("%s: new primary's first %s beat is channel beat %0d, old primary published %0d", name,
                          what, new_beats.size() > 0 ? int'(new_beats[0][63:0]) : -1, old_beats.size()));
  endfunction

  // ==========================================================================
  // Primary reset at a phase of an interval, then failover
  // ==========================================================================
  // Phases 0 to 3: one to four records into an interval of four; 4: just
  // after a boundary; 5: just after a digest
  task reset_then_failover(string name, int phase, bit quiet_on, int ready_percent, bit at_beat, int beat);
    mirror_view_t view;
    logic [63:0] frontier_ts;
    begin_strips(quiet_on, 2, 3);
    smooth_link();
    link.out_ready_percent = ready_percent;
    if (ready_percent < 100) begin
      link.delay_max = 10;
      link.published_delay_max = 30;
    end
    traffic.gap_max_ns = 2;
    for (int i = 0; i < 400; i++) begin
      if (traffic.random.chance(1)) random_kill();
      traffic.random_message();
      if (i % 64 == 63) traffic.heartbeats_all();
    end
    begin
      longint start = env.sys.monitor_cb.cycle;
      bit hit = 0;
      int seen = 0;
      int in_interval = 0;
      while (!hit && env.sys.monitor_cb.cycle - start < 200_000) begin
        @(env.sys.monitor_cb);
        if (link.taken.size() == seen) continue;
        for (; seen < link.taken.size(); seen++) begin
          int kind = beat_kind(link.taken[seen].user);
          if (kind == LINK_RECORD) in_interval++;
          if (kind == LINK_BOUNDARY) in_interval = 0;
        end
        if (at_beat) hit = link.taken.size() >= beat;
        else if (link.records_taken >= 40) begin
          int kind = beat_kind(link.taken[seen - 1].user);
          if (phase < 4) hit = kind == LINK_RECORD && in_interval == phase + 1;
          else hit = kind == (phase == 4 ? LINK_BOUNDARY : LINK_DIGEST);
        end
      end
      expect_true(hit, $sformatf("%s: reset point reached", name));
      reset_primary_now();
    end
    $display("%s: primary reset after %0d beats, %0d records taken", name, link.taken.size(), link.records_taken);
    wait_link_idle(300);
    frontier_ts = mirrored_frontier();
    failover();
    read_mirror(standby, view);
    $display("%s: after failover %s", name, view_text(view));
    expect_true(view.status[ST_LINK_ERROR] == 0, "no link error");
    expect_true(view.dropped == view.intervals - view.compared, "own digests without partner dropped");
    kill_targets.delete();
    new_primary_traffic(120, frontier_ts - 64'd3);
    standby.drain();
    check_failover(name, 0);
    env.sys.drive_cb.rst_n <= 1'b1;
    env.wait_cycles(4);
  endtask

  task pair_primary_reset();
    for (int phase = 0; phase < 6; phase++)
      reset_then_failover($sformatf("pair_primary_reset phase %0d", phase), phase, phase % 2, 100, 0, 0);
  endtask

  task pair_out_backpressure_reset();
    hsm_tb_random pick = new(seed ^ 64'hB0B0);
    for (int run = 0; run < 3; run++) begin
      int beat = pick.range(30, 260);
      reset_then_failover($sformatf("pair_out_backpressure_reset beat %0d", beat), 0, run == 1, 15, 1, beat);
    end
  endtask

  // ==========================================================================
  // Link cut at a beat, primary still running, then failover
  // ==========================================================================
  task pair_link_cut();
    hsm_tb_random pick = new(seed ^ 64'hC07C);
    for (int run = 0; run < 3; run++) begin
      int beat = pick.range(20, 300);
      logic [63:0] frontier_ts;
      begin_strips(run == 2, 3);
      rough_link();
      link.cut_after = beat;
      pair_stream(500, 1, 0);
      env.wait_cycles(2000);
      freeze_primary(0);
      wait_link_idle(300);
      expect_true(link.taken.size() == beat, $sformatf("link cut after beat %0d (%0d taken)", beat, link.taken.size()));
      frontier_ts = mirrored_frontier();
      failover();
      kill_targets.delete();
      new_primary_traffic(150, frontier_ts - 64'd3);
      standby.drain();
      check_failover($sformatf("pair_link_cut beat %0d", beat), 1);
    end
  endtask

  // ==========================================================================
  // Detach with mirror in never ready
  // ==========================================================================
  task pair_detach_stuck();
    int taken_before;
    bit showing;
    logic [31:0] value;
    begin_strips(0, 4);
    rough_link();
    pair_stream(300, 1, 0);
    link.hold_out = 1;
    pair_stream(300, 1, 0);
    env.wait_cycles(3000);
    taken_before = link.taken.size();
    showing = link.out_held;
    env.apb.write(REG_MIRROR_CTRL, mirror_ctrl(MODE_OFF, 0, 4));
    env.apb.read(REG_MIRROR_CTRL, value);
    expect_true(value == mirror_ctrl(MODE_OFF, 0, 4), "detach taken while stuck");
    pair_stream(800, 1, 0);
    env.drain();
    failures += env.check_all();
    env.summary("pair_detach_stuck");

    // The beat shown at the detach is still offered, then nothing more
    link.hold_out = 0;
    env.wait_cycles(500);
    expect_true(link.taken.size() == taken_before + showing,
                $sformatf("mirror out gave %0d beats after the hold, showing %0b at the detach",
                          link.taken.size() - taken_before, showing));
    failures += link.errors;
    link.errors = 0;
  endtask

  // ==========================================================================
  // Reset of one engine alone, an access in its first cycle after reset
  // ==========================================================================
  task pair_reset_standby();
    logic [31:0] value;
    mirror_view_t view;
    int delivered_before;
    longint full_before;
    begin_strips(0, 4);
    rough_link();
    pair_stream(400, 1, 0);
    for (int i = 0; i < 300; i++) traffic.random_message();

    // Standby reset while records flow
    wait_records(450);
    full_before = link.full_cycles;
    standby.sys.drive_cb.rst_n <= 1'b0;
    repeat (300) @(standby.sys.monitor_cb);
    expect_true(link.full_cycles > full_before, "primary's mirror out waited while the standby was in reset");
    delivered_before = link.delivered.size();
    standby.sys.drive_cb.rst_n <= 1'b1;
    standby.apb.read(REG_ID, value);
    expect_true(value == ID_VALUE, "standby ID read in the first cycle after reset");
    for (int i = 0; i < 300; i++) traffic.random_message();
    traffic.heartbeats_all();
    wait_sent();
    finish_check("pair_reset_standby");
    wait_link_idle();
    read_mirror(standby, view);
    $display("pair_reset_standby: standby %s", view_text(view));
    expect_true(view.ctrl == MIRROR_CTRL_RESET, "standby OFF after its reset");
    expect_true(view.discarded == 64'(link.delivered.size() - delivered_before),
                $sformatf("standby discarded %0d beats, %0d delivered after its reset", view.discarded,
                          link.delivered.size() - delivered_before));
    expect_true(link.delivered.size() == link.taken.size(), "link drained into the OFF standby");
    failures += link.errors + back_link.errors;
  endtask

  task pair_reset_primary();
    logic [31:0] value;
    mirror_view_t view;
    logic [255:0] standby_records[$];
    logic [255:0] mirrored[$];
    int taken_at_reset;
    begin_strips(1, 4);
    rough_link();
    pair_stream(400, 1, 0);
    for (int i = 0; i < 300; i++) traffic.random_message();
    wait_records(450);
    taken_at_reset = link.taken.size();

    // Primary reset in mid-traffic
    env.sys.drive_cb.rst_n <= 1'b0;
    repeat (20) @(env.sys.monitor_cb);
    foreach (env.ports[p]) env.ports[p].flush();
    env.dram.reset();
    env.clear_state();
    env.sys.drive_cb.rst_n <= 1'b1;
    env.apb.read(REG_ID, value);
    expect_true(value == ID_VALUE, "primary ID read in the first cycle after reset");
    env.apb.read(REG_MIRROR_CTRL, value);
    expect_true(value == MIRROR_CTRL_RESET, "primary OFF after its reset");

    // The standby waits, keeps its state and takes failover
    wait_link_idle(300);
    read_mirror(standby, view);
    expect_true(view.status[ST_LINK_ERROR] == 0 && view.status[ST_IN_FLIGHT] == 0, "standby idle without error");
    standby.drain();
    standby.move_bursts();
    standby.journal.stream(standby_records);
    foreach (link.delivered[i]) if (beat_kind(link.delivered[i].user) == LINK_RECORD) mirrored.push_back(link.delivered[i].data);
    compare_streams("journal against the mirrored records", standby_records, mirrored);
    failover(MODE_OFF);

    // The primary runs again alone, OFF, against the model
    env.configure();
    traffic.env = env;
    traffic.restart(now_ns() + 300, seed ^ 7, seed ^ 9, 64'h10_0000);
    for (int i = 0; i < 500; i++) traffic.random_message();
    traffic.heartbeats_all();
    wait_sent();
    finish_check("pair_reset_primary");
    expect_true(link.taken.size() == taken_at_reset, "primary sends nothing on mirror out after its reset");
    failures += link.errors + back_link.errors;
  endtask

  // ==========================================================================
  // Link rate and throughput at full rate
  // ==========================================================================
  task backlog_stream(int messages);
    traffic.gap_max_ns = 1;
    traffic.heartbeat_percent = 0;
    traffic.bad_percent = 0;
    traffic.mass_percent = 0;
    traffic.control_percent = 0;
    traffic.cancel_percent = 15;
    traffic.replace_percent = 10;
    for (int i = 0; i < messages; i++) traffic.random_message();
    for (int p = 0; p < PORTS; p++) foreach (env.ports[p].pending[i]) env.ports[p].pending[i].arrival = 0;
  endtask

  task measure_window(output real release_rate, output real beat_rate, output longint released_count,
                      output longint window_cycles);
    logic [63:0] released[2];
    int beats[2];
    longint cycles[2];
    while (env.report_monitor.beats.size() == 0) env.wait_cycles(1);
    env.wait_cycles(RATE_SETTLE_CYCLES);
    env.apb.read64(REG_CNT_RELEASED, released[0]);
    beats[0] = link.taken.size();
    cycles[0] = env.sys.monitor_cb.cycle;
    env.wait_cycles(RATE_WINDOW_CYCLES);
    env.apb.read64(REG_CNT_RELEASED, released[1]);
    beats[1] = link.taken.size();
    cycles[1] = env.sys.monitor_cb.cycle;
    released_count = longint'(released[1] - released[0]);
    window_cycles = cycles[1] - cycles[0];
    release_rate = real'(released[1] - released[0]) / real'(cycles[1] - cycles[0]);
    beat_rate = real'(beats[1] - beats[0]) / real'(cycles[1] - cycles[0]);
  endtask

  task pair_link_rate();
    real release_rate, beat_rate;
    longint released_count, window_cycles;
    int messages = plusarg_int("MESSAGES", 6000);
    env.standard_tables(8, 64 * env.config_.num_lanes);
    begin_pair(8191, 1, 2, 3, MODE_STANDBY, MODE_PRIMARY, 0);
    traffic.instruments = 64 * env.config_.num_lanes;
    smooth_link();
    backlog_stream(messages);
    measure_window(release_rate, beat_rate, released_count, window_cycles);
    $display("pair_link_rate: %0.4f link beats a cycle at INTERVAL 2 and MIRROR_IDLE 3 (limit 0.75), release rate %0.4f messages a cycle (%0.1f M/s), link full %0d cycles",
             beat_rate, release_rate, release_rate * 600.0, link.full_cycles);
    expect_true(beat_rate > 0.0 && beat_rate <= 0.75, $sformatf("link rate %0.4f <= 0.75 beats a cycle", beat_rate));
    expect_true(2 * released_count + 2 >= window_cycles, $sformatf("full release rate during the window (%0.4f)", release_rate));
    finish_pair("pair_link_rate");
  endtask

  task pair_throughput();
    real release_rate, beat_rate;
    longint released_count, window_cycles;
    longint ack_worst = 0, fill_worst = 0;
    int messages = plusarg_int("MESSAGES", 6000);

    // Unloaded latency with the mirror on
    begin_pair(0, 1, 8, 64);
    smooth_link();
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
      ack = port_latency(take.client_id, RPT_ACK) - ingress_cycles;
      fill = port_latency(take.client_id, RPT_FILL, traffic.last_order_id()) - ingress_cycles;
      expect_true(ack >= 0 && fill >= 0, "acknowledgement and fill seen at the report port");
      if (ack > ack_worst) ack_worst = ack;
      if (fill > fill_worst) fill_worst = fill;
    end
    finish_pair("pair_throughput latency", 0);
    $display("pair_throughput: release to acknowledgement %0d cycles (target 24), release to first fill %0d cycles (target 32), mirror PRIMARY",
             ack_worst, fill_worst);
    expect_true(ack_worst <= 24, $sformatf("acknowledgement latency %0d <= 24", ack_worst));
    expect_true(fill_worst <= 32, $sformatf("first-fill latency %0d <= 32", fill_worst));

    // Release rate with every port backlogged
    env.standard_tables(8, 64 * env.config_.num_lanes);
    begin_pair(8191, 1, 8, 64, MODE_STANDBY, MODE_PRIMARY, 0);
    traffic.instruments = 64 * env.config_.num_lanes;
    smooth_link();
    backlog_stream(messages);
    measure_window(release_rate, beat_rate, released_count, window_cycles);
    $display("pair_throughput: release rate %0.4f messages a cycle, %0.1f M messages/s at 600 MHz (target 300), link %0.4f beats a cycle, link full %0d cycles",
             release_rate, release_rate * 600.0, beat_rate, link.full_cycles);
    // One release every two cycles; the two APB samples may differ by one cycle in phase
    expect_true(2 * released_count + 2 >= window_cycles, $sformatf("release rate %0.1f M/s reaches 300", release_rate * 600.0));
    finish_pair("pair_throughput");
    expect_true(link.full_cycles == 0, $sformatf("QUIET standby kept up (link full %0d cycles)", link.full_cycles));
  endtask

  // --------------------------------------------------------------------------
  // Dispatch
  // --------------------------------------------------------------------------
  virtual task run(string name);
    case (name)
      "mirror_off":                  mirror_off();
      "mirror_refused_writes":       refused_writes();
      "pair_random":                 pair_random();
      "pair_replay":                 pair_replay();
      "pair_interval_2":             pair_interval(2);
      "pair_interval_16":            pair_interval(16);
      "pair_idle_close":             pair_idle_close();
      "pair_queue_full":             pair_queue_full();
      "pair_flip_bit":               pair_flip_bit();
      "pair_link_error_kind":        pair_link_error(CAUSE_UNKNOWN_KIND);
      "pair_link_error_seq":         pair_link_error(CAUSE_BOUNDARY_SEQ);
      "pair_failover_quiet":         failover_run("pair_failover_quiet", 1, 1, 1200, 500, 1);
      "pair_failover_sessions":      failover_run("pair_failover_sessions", 0, 0, 1200, 500, 2);
      "pair_primary_reset":          pair_primary_reset();
      "pair_out_backpressure_reset": pair_out_backpressure_reset();
      "pair_link_cut":               pair_link_cut();
      "pair_detach_stuck":           pair_detach_stuck();
      "pair_reset_standby":          pair_reset_standby();
      "pair_reset_primary":          pair_reset_primary();
      "pair_link_rate":              pair_link_rate();
      "pair_throughput":             pair_throughput();
      "pair_seq_wrap_standby", "pair_seq_wrap_random", "pair_detach_hold", "pair_failover_first_digest",
      "pair_standby_reset_replay": begin
        hsm_tb_pair_tests_edges edges = new(env, standby, link, back_link, seed);
        edges.run(name);
        failures += edges.failures;
      end
      default:                       super.run(name);
    endcase
  endtask
endclass
