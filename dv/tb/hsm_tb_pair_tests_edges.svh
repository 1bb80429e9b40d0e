// ============================================================================
// hsm_tb_pair_tests_edges.svh : pair tests of wrap, detach, failover, reset
// ============================================================================

typedef struct {
  longint       cycle;
  bit           live;
  logic         valid;
  logic [255:0] data;
  logic [82:0]  user;
} mirror_sample_t;

class hsm_tb_pair_tests_edges extends hsm_tb_pair_tests;

  // Mirror out as seen at every clock edge
  mirror_sample_t samples[$];
  bit sampling;

  function new(hsm_tb_env primary, hsm_tb_env standby, hsm_tb_pair_link link, hsm_tb_pair_link back_link,
               bit [63:0] seed);
    super.new(primary, standby, link, back_link, seed);
  endfunction

  // ==========================================================================
  // Helpers
  // ==========================================================================
  task wait_until_taken(int beats, string what, longint limit = 100_000);
    longint start = env.sys.monitor_cb.cycle;
    while (link.taken.size() < beats && env.sys.monitor_cb.cycle - start < limit) @(env.sys.monitor_cb);
    expect_true(link.taken.size() >= beats, $sformatf("%s: %0d beats on the link (%0d)", what, beats,
                                                      link.taken.size()));
  endtask

  task wait_published(hsm_tb_env engine, int reports, int updates, longint limit = 100_000);
    longint start = engine.sys.monitor_cb.cycle;
    while ((engine.report_monitor.beats.size() < reports || engine.md_monitor.beats.size() < updates) &&
           engine.sys.monitor_cb.cycle - start < limit)
      @(engine.sys.monitor_cb);
    expect_true(engine.report_monitor.beats.size() >= reports && engine.md_monitor.beats.size() >= updates,
                $sformatf("%0d reports and %0d updates published (%0d, %0d)", reports, updates,
                          engine.report_monitor.beats.size(), engine.md_monitor.beats.size()));
  endtask

  task resting_adds(int count, int port, int instrument);
    traffic.gap_max_ns = 2;
    for (int i = 0; i < count; i++)
      traffic.send(traffic.add(port * 256 + 2, instrument, 0, traffic.base(instrument) + 100 - (i % 9), 10 + i), port, 0);
  endtask

  // Digests in the link stream of the new primary, against CRCs over the
  // beats that left its merger: those consumed under QUIET (the old
  // primary's, beat for beat) and then its own port beats
  function void check_new_digests(string name, int first_rpt_beats, int first_md_beats);
    logic [255:0] reports[$];
    logic [255:0] updates[$];
    logic [63:0] first_seq = '0;
    logic [63:0] last_seq = '0;
    int interval = 0;
    int records = 0;
    int digests = 0;
    int boundaries = 0;
    interval_seen_t ranges[$];

    // Channel streams in output order
    begin
      int consumed = standby.report_monitor.beats.size() > 0 ? int'(standby.report_monitor.beats[0][63:0]) : 0;
      for (int i = 0; i < consumed && i < env.report_monitor.beats.size(); i++) reports.push_back(env.report_monitor.beats[i]);
      foreach (standby.report_monitor.beats[i]) reports.push_back(standby.report_monitor.beats[i]);
      consumed = standby.md_monitor.beats.size() > 0 ? int'(standby.md_monitor.beats[0][63:0]) : 0;
      for (int i = 0; i < consumed && i < env.md_monitor.beats.size(); i++) updates.push_back(env.md_monitor.beats[i]);
      foreach (standby.md_monitor.beats[i]) updates.push_back(standby.md_monitor.beats[i]);
    end

    // Last boundary taken as standby
    foreach (link.delivered[i]) if (beat_kind(link.delivered[i].user) == LINK_BOUNDARY) begin
      link_digest_t boundary = link.delivered[i].data;
      last_seq = boundary.last_seq;
      interval = int'(boundary.interval) + 1;
    end
    first_seq = last_seq + 1;

    for (int i = 0; i < back_link.taken.size(); i++) begin
      link_beat_t beat = back_link.taken[i];
      link_digest_t digest = beat.data;
      case (beat_kind(beat.user))
        LINK_RECORD: records++;
        LINK_BOUNDARY: begin
          interval_seen_t range;
          logic [63:0] expected_last = 64'(env.config_.seq_base) + 64'(mirrored_records + records - back_records_before) - 1;
          range.first_seq = ranges.size() == 0 ? first_seq : ranges[$].last_seq + 1;
          range.last_seq = digest.last_seq;
          expect_true(int'(digest.interval) == interval + boundaries && digest.last_seq == expected_last,
                      $sformatf("%s: new primary boundary %0d is interval %0d last %0d, expected interval %0d last %0d",
                                name, boundaries, digest.interval, digest.last_seq, interval + boundaries,
                                expected_last));
          ranges.push_back(range);
          boundaries++;
        end
        LINK_DIGEST: begin
          logic [63:0] report_crc = '0;
          logic [63:0] update_crc = '0;
          int report_count = 0;
          int update_count = 0;
          if (digests >= ranges.size()) begin
            $error("%s: new primary digest %0d before its boundary", name, digests);
            failures++;
            continue;
          end
          foreach (reports[r]) if (seq_within(reports[r][127:64], ranges[digests].first_seq, ranges[digests].last_seq)) begin
            report_crc = crc64_beat(report_crc, reports[r]);
            report_count++;
          end
          foreach (updates[u]) if (seq_within(updates[u][127:64], ranges[digests].first_seq, ranges[digests].last_seq)) begin
            update_crc = crc64_beat(update_crc, updates[u]);
            update_count++;
          end
          $display("%s: new primary digest of interval %0d (%0d to %0d): %0d reports crc %016h, %0d updates crc %016h; expected %0d %016h, %0d %016h",
                   name, digest.interval, ranges[digests].first_seq, ranges[digests].last_seq, digest.rpt_beats,
                   digest.rpt_crc, digest.md_beats, digest.md_crc, report_count, report_crc, update_count, update_crc);
          expect_true(int'(digest.interval) == interval + digests && digest.last_seq == ranges[digests].last_seq,
                      $sformatf("%s: digest %0d names interval %0d last %0d", name, digests, digest.interval,
                                digest.last_seq));
          expect_true(digest.rpt_beats == 16'(report_count) && digest.rpt_crc == report_crc &&
                      digest.md_beats == 16'(update_count) && digest.md_crc == update_crc,
                      $sformatf("%s: digest of interval %0d holds %0d reports and %0d updates, expected %0d and %0d",
                                name, digest.interval, digest.rpt_beats, digest.md_beats, report_count, update_count));
          if (digests == 0)
            expect_true(report_count == first_rpt_beats && update_count == first_md_beats,
                        $sformatf("%s: first interval of the new primary covers %0d reports and %0d updates, the scenario gives %0d and %0d",
                                  name, report_count, update_count, first_rpt_beats, first_md_beats));
          digests++;
        end
        default: ;
      endcase
    end
    expect_true(digests > 0 && digests == boundaries,
                $sformatf("%s: new primary sent %0d digests for %0d boundaries", name, digests, boundaries));
  endfunction

  // ==========================================================================
  // STANDBY across 2^64: records, boundaries and digests around the wrap
  // ==========================================================================
  task pair_seq_wrap_standby();
    mirror_view_t view;
    env.config_.seq_base = longint'(64'hFFFF_FFFF_FFFF_FFF6);
    begin_pair(60, 0, 2, 64);
    smooth_link();
    resting_adds(20, 5, 2);
    for (int i = 0; i < 20; i++)
      traffic.send(traffic.add(6 * 256 + 2, 4, 1, traffic.base(4) + 140 + (i % 7), 5 + i), 6, 0);
    traffic.heartbeats_all();
    wait_sent(200_000);
    finish_pair("pair_seq_wrap_standby");
    read_mirror(standby, view);
    expect_true(view.compared >= 64'd10 && view.compared == 64'(intervals_seen.size()) &&
                view.status[ST_MISMATCH_RPT] == 0 && view.status[ST_MISMATCH_MD] == 0 &&
                view.status[ST_IN_FLIGHT] == 0,
                $sformatf("every interval compared equal across the wrap (%0d sent): %s", intervals_seen.size(),
                          view_text(view)));
    expect_true(view.next_seq == 64'd30, $sformatf("standby NEXT_SEQ %0d after 40 records from 2^64 - 10", view.next_seq));
  endtask

  // Beats of records before the wrap that left the primary's ports after a
  // boundary past the wrap had been taken on mirror out
  function int beats_behind_wrap();
    longint bounded_at = -1;
    int count = 0;
    foreach (link.taken[i]) if (beat_kind(link.taken[i].user) == LINK_BOUNDARY) begin
      link_digest_t boundary = link.taken[i].data;
      if (!seq_earlier(boundary.last_seq, '0)) begin
        bounded_at = link.taken[i].cycle;
        break;
      end
    end
    if (bounded_at < 0) return 0;
    foreach (env.report_monitor.beats[i])
      count += env.report_monitor.cycles[i] > bounded_at && seq_earlier(env.report_monitor.beats[i][127:64], '0);
    foreach (env.md_monitor.beats[i])
      count += env.md_monitor.cycles[i] > bounded_at && seq_earlier(env.md_monitor.beats[i][127:64], '0);
    return count;
  endfunction

  // Outputs of both engines held not ready from a few records before the
  // wrap, so the releases run past it while earlier beats wait
  task hold_outputs_at_wrap(int records, int cycles, int ready);
    longint start = env.sys.monitor_cb.cycle;
    while (link.records_taken < records && env.sys.monitor_cb.cycle - start < 1_000_000) @(env.sys.monitor_cb);
    outputs_ready(0);
    env.wait_cycles(cycles);
    outputs_ready(ready);
  endtask

  // Random traffic on four lanes with 200 records before the wrap, the
  // interval at 32 records and the outputs stalled across the wrap, so
  // boundaries past the wrap reach the digest unit while beats of earlier
  // records are still to come
  task pair_seq_wrap_random();
    mirror_view_t view;
    int behind;
    env.config_.seq_base = longint'(64'hFFFF_FFFF_FFFF_FF38);
    begin_strips(0, 5, 64);
    rough_link(30);
    fork
      pair_stream(plusarg_int("MESSAGES", 600), 1, 0);
      hold_outputs_at_wrap(192, 600, 30);
    join

    // Every boundary gets its digest. Checked first, because a stalled digest
    // unit otherwise shows only as messages never released.
    begin
      longint start = env.sys.monitor_cb.cycle;
      while (env.sys.monitor_cb.cycle - start < 200_000 &&
             !(env.ports_empty() && link.idle() && link.digests_taken == link.boundaries_taken))
        @(env.sys.monitor_cb);
      expect_true(link.digests_taken == link.boundaries_taken,
                  $sformatf("pair_seq_wrap_random: primary sent %0d digests for %0d boundaries and %0d records",
                            link.digests_taken, link.boundaries_taken, link.records_taken));
    end

    finish_pair("pair_seq_wrap_random");
    behind = beats_behind_wrap();
    read_mirror(standby, view);
    $display("pair_seq_wrap_random: %0d intervals, %0d beats before the wrap published after a boundary past it",
             intervals_seen.size(), behind);
    expect_true(behind > 0, "a boundary past the wrap was queued while beats before the wrap waited in the merger");
    expect_true(view.status[ST_MISMATCH_RPT] == 0 && view.status[ST_MISMATCH_MD] == 0 && view.compared > 0,
                $sformatf("no mismatch across the wrap: %s", view_text(view)));
  endtask

  // ==========================================================================
  // Detach: mirror out holds the data of its last transfer
  // ==========================================================================
  task sample_mirror_out();
    forever begin
      mirror_sample_t sample;
      @(link.vif.link_cb);
      if (!sampling) continue;
      sample.cycle = env.sys.monitor_cb.cycle;
      sample.live = env.sys.monitor_cb.rst_n === 1'b1;
      sample.valid = link.vif.link_cb.out_tvalid;
      sample.data = link.vif.link_cb.out_tdata;
      sample.user = link.vif.link_cb.out_tuser;
      samples.push_back(sample);
    end
  endtask

  // Every sample against the transfers the link made. The detach write
  // starts after detach_cycle.
  function void check_held(string name, longint detach_cycle);
    int next = 0;
    int shown = 0;
    bit have_last = 0;
    link_beat_t last;
    int early = 0, late = 0;
    foreach (samples[i]) begin
      mirror_sample_t sample = samples[i];
      if (!sample.live) begin
        have_last = 0;
        continue;
      end
      if (next < link.taken.size() && link.taken[next].cycle == sample.cycle) begin
        if (sample.valid !== 1'b1 || sample.data !== link.taken[next].data || sample.user !== link.taken[next].user) begin
          $error("%s: link transfer %0d at cycle %0d not seen in the samples", name, next, sample.cycle);
          failures++;
        end
        last = link.taken[next++];
        have_last = 1;
        continue;
      end
      if (sample.valid === 1'b1 || !have_last) continue;
      if (sample.data !== last.data || sample.user !== last.user) begin
        if (sample.cycle > detach_cycle) late++;
        else early++;
        if (shown++ < 3)
          $error("%s: cycle %0d (%0s the detach write) mir_out_tvalid low with tdata %064h tuser %021h, last transfer tdata %064h tuser %021h",
                 name, sample.cycle, sample.cycle > detach_cycle ? "from" : "before", sample.data, sample.user,
                 last.data, last.user);
      end
    end
    expect_true(next == link.taken.size(), $sformatf("%s: %0d of %0d transfers matched the samples", name, next,
                                                     link.taken.size()));
    expect_true(early + late == 0, $sformatf("%s: data held while tvalid low (%0d cycles differ before the detach write, %0d from it on)",
                                               name, early, late));
  endfunction

  task pair_detach_hold();
    hsm_tb_random pick = new(seed ^ 64'hDE7A);
    int runs = plusarg_int("RUNS", 8);
    int dropped = 0;
    logic [63:0] queued;
    fork
      sample_mirror_out();
    join_none
    for (int run = 0; run < runs; run++) begin
      int interval = pick.range(2, 5);
      int idle = pick.range(3, 42);
      int delay = pick.range(100, 400);
      longint detach_cycle;
      int taken_at_detach;
      string name = $sformatf("pair_detach_hold run %0d (INTERVAL %0d, MIRROR_IDLE %0d, detach %0d cycles after the first beat)", run,
                              interval, idle, delay);
      sampling = 0;
      begin_pair(60, 0, interval, idle, MODE_OFF, MODE_PRIMARY);
      link.out_ready_percent = pick.range(20, 80);
      samples.delete();
      sampling = 1;

      // 100 messages on three ports, detach in mid-stream
      traffic.gap_max_ns = 4;
      for (int i = 0; i < 100; i++) begin
        int port = 4 + pick.below(3);
        traffic.random_add(port, traffic.pick_session(port));
      end
      wait_until_taken(1, name);
      env.wait_cycles(delay);
      detach_cycle = env.sys.monitor_cb.cycle;
      env.apb.write(REG_MIRROR_CTRL, mirror_ctrl(MODE_OFF, 0, interval));
      taken_at_detach = link.taken.size();
      traffic.heartbeats_all();
      wait_sent(200_000);
      env.drain();
      env.wait_cycles(200);
      sampling = 0;
      failures += env.check_all();
      env.summary(name);
      $display("%s: %0d beats taken, %0d of them after the detach, %0d samples", name, link.taken.size(),
               link.taken.size() - taken_at_detach, samples.size());
      check_held(name, detach_cycle);
      failures += link.errors;
      link.errors = 0;
      env.apb.read64(REG_CNT_MIR_RECORDS, queued);
      dropped += int'(queued) - link.count_kind(LINK_RECORD);
    end
    expect_true(dropped > 0, $sformatf("detach dropped queued records in some run (%0d in all)", dropped));
  endtask

  // ==========================================================================
  // First digest of a primary made by failover
  // ==========================================================================
  // Six records and an idle close, four records, the link cut before their
  // boundary, failover, then 40 resting adds
  task failover_replayed();
    string name = "pair_failover_first_digest replayed";
    env.config_.seq_base = 1000;
    begin_pair(60, 0, 4, 64);
    smooth_link();
    resting_adds(6, 1, 3);
    wait_sent(100_000);
    wait_until_taken(8, name);
    link.cut_after = 12;
    resting_adds(4, 1, 3);
    wait_sent(100_000);
    wait_until_taken(12, name);
    wait_published(standby, 10, 10);
    freeze_primary(0);
    env.wait_cycles(300);
    failover();
    resting_adds(40, 1, 3);
    traffic.heartbeats_all();
    wait_sent(200_000);
    standby.drain();
    standby.wait_cycles(500);
    check_failover(name, 1);
    check_new_digests(name, 20, 20);
  endtask

  // QUIET: interval 1 closed, its digest held back with the last two beats
  // of each channel, failover, then 40 resting adds
  task failover_held();
    string name = "pair_failover_first_digest held";
    env.config_.seq_base = 1000;
    begin_pair(60, 1, 4, 64);
    smooth_link();
    resting_adds(6, 1, 3);
    wait_sent(100_000);
    wait_until_taken(8, name);
    resting_adds(2, 1, 3);
    wait_sent(100_000);
    wait_published(env, 8, 8);
    env.report_monitor.ready_percent = 0;
    env.md_monitor.ready_percent = 0;
    resting_adds(2, 1, 3);
    wait_sent(100_000);
    wait_until_taken(13, name);
    env.wait_cycles(300);
    expect_true(link.taken.size() == 13 && beat_kind(link.taken[12].user) == LINK_BOUNDARY,
                $sformatf("%s: interval 1 closed and its digest held back (%0d beats)", name, link.taken.size()));
    freeze_primary(1);
    failover();
    resting_adds(40, 1, 3);
    traffic.heartbeats_all();
    wait_sent(200_000);
    standby.drain();
    standby.wait_cycles(500);
    check_failover(name, 1);
    check_new_digests(name, 16, 16);
  endtask

  task pair_failover_first_digest();
    failover_replayed();
    failover_held();
  endtask

  // ==========================================================================
  // One-cycle reset of a STANDBY replaying port 8, then a checked run alone
  // ==========================================================================
  task pair_standby_reset_replay();
    int first = plusarg_int("FIRST_DELAY", 0);
    int last = plusarg_int("LAST_DELAY", 23);
    for (int delay = first; delay <= last; delay++) begin
      string name = $sformatf("pair_standby_reset_replay reset %0d cycles after the first record", delay);
      logic [31:0] value;
      longint start;
      begin_pair(60, 0, 4, 64);
      smooth_link();
      traffic.gap_max_ns = 2;
      for (int i = 0; i < 12; i++)
        traffic.send(traffic.add(8 * 256 + 1 + (i % 6), 8 + (i % 3), i % 2, traffic.base(8 + (i % 3)) + (i % 2 ? 150 : 100), 4 + i), 8, 0);

      // One cycle of reset after the first record
      start = standby.sys.monitor_cb.cycle;
      while (link.delivered.size() == 0 && standby.sys.monitor_cb.cycle - start < 100_000) @(standby.sys.monitor_cb);
      expect_true(link.delivered.size() > 0, {name, ": first record taken"});
      repeat (delay) @(standby.sys.monitor_cb);
      standby.sys.drive_cb.rst_n <= 1'b0;
      @(standby.sys.monitor_cb);
      standby.sys.drive_cb.rst_n <= 1'b1;
      foreach (standby.ports[p]) standby.ports[p].flush();
      standby.dram.reset();
      standby.clear_state();
      standby.apb.read(REG_MIRROR_CTRL, value);
      expect_true(value == MIRROR_CTRL_RESET, $sformatf("%s: MIRROR_CTRL %08h after reset", name, value));

      // The primary drains into the OFF standby
      traffic.heartbeats_all();
      wait_sent(100_000);
      env.drain();
      failures += env.check_all();
      wait_link_idle(300, 200_000);

      // The standby alone, loaded again and checked
      standby.configure();
      traffic.env = standby;
      traffic.restart(now_ns() + 300, seed ^ delay, seed ^ 64'h5AFE, 64'h40_0000);
      for (int i = 0; i < 200; i++) traffic.random_message();
      traffic.heartbeats_all();
      wait_sent(200_000);
      standby.drain();
      failures += standby.check_all();
      standby.summary(name);
      failures += link.errors + back_link.errors;
      link.errors = 0;
      back_link.errors = 0;
    end
  endtask

  // --------------------------------------------------------------------------
  // Dispatch
  // --------------------------------------------------------------------------
  virtual task run(string name);
    case (name)
      "pair_seq_wrap_standby":      pair_seq_wrap_standby();
      "pair_seq_wrap_random":       pair_seq_wrap_random();
      "pair_detach_hold":           pair_detach_hold();
      "pair_failover_first_digest": pair_failover_first_digest();
      "pair_standby_reset_replay":  pair_standby_reset_replay();
      default: begin
        $error("unknown test %s", name);
        failures++;
      end
    endcase
  endtask
endclass
