// ============================================================================
// hsm_tb_pair_env.svh : pair setup, link and standby checks, failover model
// ============================================================================

// ----------------------------------------------------------------------------
// Mirror registers
// ----------------------------------------------------------------------------
localparam int REG_MIRROR_CTRL          = 12'h0C0;
localparam int REG_MIRROR_IDLE          = 12'h0C4;
localparam int REG_MIRROR_STATUS        = 12'h0C8;
localparam int REG_MIRROR_FAIL_INTERVAL = 12'h0CC;
localparam int REG_MIRROR_FAIL_FIRST_LO = 12'h0D0;
localparam int REG_MIRROR_FAIL_LAST_LO  = 12'h0D8;
localparam int REG_MIRROR_LAST_COMPARED = 12'h0E0;
localparam int REG_CNT_MIR_RECORDS      = 12'h140;
localparam int REG_CNT_MIR_INTERVALS    = 12'h148;
localparam int REG_CNT_MIR_COMPARED     = 12'h150;
localparam int REG_CNT_MIR_DISCARDED    = 12'h158;
localparam int REG_CNT_MIR_DROPPED      = 12'h160;

localparam int MODE_OFF     = 0;
localparam int MODE_PRIMARY = 1;
localparam int MODE_STANDBY = 2;

// MIRROR_STATUS bits
localparam int ST_LINK_ERROR = 0;
localparam int ST_MISMATCH_RPT = 4;
localparam int ST_MISMATCH_MD = 5;
localparam int ST_COMPARED = 6;
localparam int ST_IN_FLIGHT = 7;
localparam int ST_HELD = 8;
localparam int ST_STARTED = 9;

// LINK_CAUSE codes
localparam int CAUSE_UNKNOWN_KIND   = 1;
localparam int CAUSE_BOUNDARY_ORDER = 2;
localparam int CAUSE_DIGEST_ORDER   = 3;
localparam int CAUSE_BOUNDARY_SEQ   = 4;

localparam int MIRROR_CTRL_RESET = 32'h0000_0800;
localparam int MIRROR_IDLE_RESET = 64;

typedef struct {
  logic [31:0] ctrl;
  logic [31:0] idle;
  logic [31:0] status;
  logic [31:0] fail_interval;
  logic [63:0] fail_first;
  logic [63:0] fail_last;
  logic [31:0] last_compared;
  logic [63:0] records;
  logic [63:0] intervals;
  logic [63:0] compared;
  logic [63:0] discarded;
  logic [63:0] dropped;
  logic [63:0] next_seq;
} mirror_view_t;

function automatic logic [31:0] mirror_ctrl(int mode, bit quiet, int interval_log2);
  return {19'd0, 5'(interval_log2), 3'd0, quiet, 2'd0, 2'(mode)};
endfunction

// Interval of the link stream as the primary closed it
typedef struct {
  logic [63:0] first_seq;
  logic [63:0] last_seq;
  int          records;
} interval_seen_t;

// ----------------------------------------------------------------------------
// Pair base: the primary is env as in every top-level test
// ----------------------------------------------------------------------------
class hsm_tb_pair_base extends hsm_tb_tests_implied_figures;
  hsm_tb_env standby;
  hsm_tb_pair_link link;
  hsm_tb_pair_link back_link;

  int interval_log2 = 8;
  int idle_cycles = 64;
  bit quiet;
  interval_seen_t intervals_seen[$];

  // Failover bookkeeping
  int mirrored_records;
  int standby_reports_before;
  int standby_updates_before;
  int back_records_before;
  int old_queued;
  int late_new;
  int throttled_list[$];

  function new(hsm_tb_env primary, hsm_tb_env standby, hsm_tb_pair_link link, hsm_tb_pair_link back_link,
               bit [63:0] seed);
    super.new(primary, seed);
    this.standby = standby;
    this.link = link;
    this.back_link = back_link;
    standby.config_ = primary.config_;
    standby.journal.config_ = primary.config_;
    standby.sequencer.config_ = primary.config_;
    standby.book.config_ = primary.config_;
  endfunction

  // ==========================================================================
  // Setup
  // ==========================================================================
  function void set_tod_offset(longint offset);
    env.sys.tod_offset = offset;
    standby.sys.tod_offset = offset;
  endfunction

  // Driver queues of the engine that takes the stream now
  task wait_sent(longint limit = 2_000_000);
    longint start = env.sys.monitor_cb.cycle;
    while (!traffic.env.ports_empty() && env.sys.monitor_cb.cycle - start < limit) @(env.sys.monitor_cb);
  endtask

  task reset_pair();
    traffic.env = env;
    foreach (env.ports[p]) begin
      env.ports[p].enabled = 1;
      env.ports[p].flush();
    end
    foreach (standby.ports[p]) begin
      standby.ports[p].enabled = 1;
      standby.ports[p].flush();
    end
    fork
      env.reset_engine();
      standby.reset_engine();
    join
    link.clear();
    back_link.clear();
    intervals_seen.delete();
  endtask

  task write_mirror(hsm_tb_env engine, int mode, bit quiet_on, int interval, int idle, bit expect_error = 0);
    engine.apb.write(REG_MIRROR_IDLE, idle, expect_error);
    engine.apb.write(REG_MIRROR_CTRL, mirror_ctrl(mode, quiet_on, interval), expect_error);
  endtask

  // Both engines reset and loaded alike, mirror settings written while
  // stopped, the standby running first
  task begin_pair(int window, bit quiet_on, int interval, int idle, int standby_mode = MODE_STANDBY,
                  int primary_mode = MODE_PRIMARY, bit tables = 1);
    env.config_.hold_window = window;
    if (tables) env.standard_tables();
    traffic.sessions_per_port = 8;
    traffic.instruments = 64;
    quiet = quiet_on;
    interval_log2 = interval;
    idle_cycles = idle;
    reset_pair();
    fork
      env.configure(0);
      standby.configure(0);
    join
    write_mirror(standby, standby_mode, quiet_on, interval, idle);
    write_mirror(env, primary_mode, 0, interval, idle);
    standby.apb.write(REG_CTRL, 1);
    env.apb.write(REG_CTRL, 1);
    traffic.restart(now_ns() + 300, seed, seed ^ 64'hA5A5);
  endtask

  // Sessions with a token bucket, drawn before the stream starts
  function void throttle_sessions(int percent);
    throttled_list.delete();
    for (int p = 0; p < PORTS; p++)
      for (int k = 1; k < 8; k++) begin
        int session = p * 256 + k;
        int interval = traffic.random.range(2, 30);
        if (!traffic.random.chance(percent)) continue;
        env.config_.set_throttle(session, interval, traffic.random.range(1, 5) * interval + traffic.random.below(interval));
        throttled_list.push_back(session);
      end
  endfunction

  // A kill by control message from the port's privileged session
  function void random_kill();
    int port = traffic.random.below(PORTS);
    int target = port * 256 + traffic.random.range(4, 7);
    traffic.send(traffic.control(port * 256, ACTION_KILL, 0, 0, 0, target), port);
  endfunction

  // The continuous-matching stream of the strip tables with kills
  task pair_stream(int messages, int kill_percent = 1, int apb_kills = 0, int heartbeat_skew = 0);
    for (int i = 0; i < messages; i++) begin
      if (kill_percent > 0 && traffic.random.chance(kill_percent)) random_kill();
      traffic.random_message();
      if (i % 64 == 63) traffic.heartbeats_all(heartbeat_skew > 0 ? traffic.timing.range(0, heartbeat_skew) : 0);
      if (i % 256 == 255) wait_sent();
      if (apb_kills > 0 && i > 0 && i % (messages / (3 * apb_kills + 1) + 1) == 0 &&
          i / (messages / (3 * apb_kills + 1) + 1) <= apb_kills) begin
        wait_sent();
        apb_kill(traffic.random.below(PORTS) * 256 + 3);
      end
    end
    traffic.heartbeats_all();
    wait_sent();
  endtask

  // ==========================================================================
  // Waits and register views
  // ==========================================================================
  task wait_link_idle(int quiet_cycles = 300, longint limit = 2_000_000);
    longint start = env.sys.monitor_cb.cycle;
    while (env.sys.monitor_cb.cycle - start < limit) begin
      longint now = env.sys.monitor_cb.cycle;
      if (link.idle() && now - link.last_taken_cycle > quiet_cycles && now - link.last_delivered_cycle > quiet_cycles)
        return;
      @(env.sys.monitor_cb);
    end
    $error("pair: mirror link still busy after %0d cycles", limit);
    failures++;
  endtask

  task read_mirror(hsm_tb_env engine, output mirror_view_t view);
    logic [31:0] value;
    engine.apb.read(REG_MIRROR_CTRL, view.ctrl);
    engine.apb.read(REG_MIRROR_IDLE, view.idle);
    engine.apb.read(REG_MIRROR_STATUS, view.status);
    engine.apb.read(REG_MIRROR_FAIL_INTERVAL, view.fail_interval);
    engine.apb.read64(REG_MIRROR_FAIL_FIRST_LO, view.fail_first);
    engine.apb.read64(REG_MIRROR_FAIL_LAST_LO, view.fail_last);
    engine.apb.read(REG_MIRROR_LAST_COMPARED, view.last_compared);
    engine.apb.read64(REG_CNT_MIR_RECORDS, view.records);
    engine.apb.read64(REG_CNT_MIR_INTERVALS, view.intervals);
    engine.apb.read64(REG_CNT_MIR_COMPARED, view.compared);
    engine.apb.read64(REG_CNT_MIR_DISCARDED, view.discarded);
    engine.apb.read64(REG_CNT_MIR_DROPPED, view.dropped);
    engine.apb.read64(REG_NEXT_SEQ_LO, view.next_seq);
  endtask

  function string view_text(mirror_view_t view);
    return $sformatf("CTRL %08h STATUS %03h records %0d intervals %0d compared %0d last %0d discarded %0d dropped %0d fail %0d (%0d..%0d) NEXT_SEQ %0d",
                     view.ctrl, view.status, view.records, view.intervals, view.compared, view.last_compared,
                     view.discarded, view.dropped, view.fail_interval, view.fail_first, view.fail_last,
                     view.next_seq);
  endfunction

  task wait_standby_idle(int limit = 100000);
    logic [31:0] status;
    for (int i = 0; i < limit; i += 10) begin
      standby.apb.read(REG_STATUS, status);
      if (status[0]) return;
      standby.wait_cycles(10);
    end
    $error("standby: STATUS.IDLE never set");
    failures++;
  endtask

  // ==========================================================================
  // Link stream against the primary's journal and checked outputs
  // ==========================================================================
  // CRC and count of the beats whose global sequence number lies in the
  // interval. The merger publishes in sequence order, so they are the next
  // run of the channel, and a beat that sorts before the interval was missed
  // by an earlier digest.
  function void interval_beats(string what, const ref logic [255:0] beats[$], ref int index,
                               input interval_seen_t seen, output logic [63:0] crc, output int count);
    crc = '0;
    count = 0;
    while (index < beats.size() && !seq_earlier(seen.last_seq, beats[index][127:64])) begin
      if (seq_within(beats[index][127:64], seen.first_seq, seen.last_seq)) begin
        crc = crc64_beat(crc, beats[index]);
        count++;
      end else begin
        $error("link: %s beat %0d of sequence number %0d lies before interval %0d to %0d and in no earlier digest",
               what, index, beats[index][127:64], seen.first_seq, seen.last_seq);
        failures++;
      end
      index++;
    end
  endfunction

  // with_model: the primary's model ran on the same records, so each record's
  // sideband can be checked against its queued message.
  function void check_link_stream(logic [255:0] records[$], logic [255:0] reports[$], logic [255:0] updates[$],
                                  bit complete, bit with_model);
    int record = 0;
    int in_interval = 0;
    int next_boundary = 0;
    int next_digest = 0;
    int report_index = 0;
    int update_index = 0;
    int shown = 0;
    int previous_kind = LINK_UNKNOWN;
    logic [63:0] seq_base = env.config_.seq_base;
    intervals_seen.delete();

    foreach (link.taken[i]) begin
      link_beat_t beat = link.taken[i];
      link_user_t user = beat.user;
      link_digest_t digest = beat.data;
      case (beat_kind(beat.user))
        LINK_RECORD: begin
          if (record >= records.size()) begin
            if (complete) begin
              $error("link: record beat %0d beyond the %0d journal records", record, records.size());
              failures++;
            end
          end else if (beat.data !== records[record]) begin
            if (shown++ < 5) $error("link: record %0d differs from the journal record", record);
            failures++;
          end else if (with_model && record < env.released.size()) begin
            queued_t item = env.sequencer.queued[env.released[record]];
            bit sideband_ok = int'(user.port) == item.port && user.key_ts == item.key_ts;
            // The firm of an injected kill is left open by the specification
            if (item.verdict == R_ACCEPTED && !item.injected)
              sideband_ok &= int'(user.firm) == item.firm && user.priv_firm == item.priv_firm;
            if (!sideband_ok) begin
              if (shown++ < 5)
                $error("link: record %0d (injected %0b) sideband port %0d firm %0d priv %0b key %0d, model port %0d firm %0d priv %0b key %0d",
                       record, item.injected, user.port, user.firm, user.priv_firm, user.key_ts, item.port, item.firm,
                       item.priv_firm, item.key_ts);
              failures++;
            end
          end
          record++;
          in_interval++;
          if (in_interval > (1 << interval_log2)) begin
            $error("link: interval %0d holds more than %0d records", next_boundary, 1 << interval_log2);
            failures++;
          end
        end
        LINK_BOUNDARY: begin
          interval_seen_t seen;
          logic [255:0] rest = beat.data;
          rest[127:64] = '0;
          rest[31:0] = '0;
          if (int'(digest.interval) != next_boundary || digest.last_seq != seq_base + 64'(record) - 1 ||
              in_interval == 0 || rest != '0 || beat.user[82:2] != '0) begin
            $error("link: boundary %0d after %0d records: interval %0d last_seq %0d, %0d records in it, spare bits %0b",
                   next_boundary, record, digest.interval, digest.last_seq, in_interval, rest != '0 || beat.user[82:2] != '0);
            failures++;
          end
          if (in_interval == (1 << interval_log2) && previous_kind != LINK_RECORD) begin
            $error("link: boundary %0d of a full interval does not follow its last record", next_boundary);
            failures++;
          end
          seen.first_seq = seq_base + 64'(record - in_interval);
          seen.last_seq = seq_base + 64'(record) - 1;
          seen.records = in_interval;
          intervals_seen.push_back(seen);
          next_boundary++;
          in_interval = 0;
        end
        LINK_DIGEST: begin
          logic [63:0] report_crc = '0;
          logic [63:0] update_crc = '0;
          int report_count = 0;
          int update_count = 0;
          if (int'(digest.interval) != next_digest || next_digest >= next_boundary || beat.user[82:2] != '0) begin
            $error("link: digest %0d is interval %0d with %0d boundaries sent", next_digest, digest.interval,
                   next_boundary);
            failures++;
          end else begin
            interval_seen_t seen = intervals_seen[next_digest];
            interval_beats("report", reports, report_index, seen, report_crc, report_count);
            interval_beats("market-data", updates, update_index, seen, update_crc, update_count);
            if (digest.last_seq != seen.last_seq || digest.rpt_crc != report_crc || digest.md_crc != update_crc ||
                digest.rpt_beats != 16'(report_count) || digest.md_beats != 16'(update_count)) begin
              $error("link: digest %0d last_seq %0d reports %0d crc %016h market data %0d crc %016h, expected %0d, %0d %016h, %0d %016h",
                     next_digest, digest.last_seq, digest.rpt_beats, digest.rpt_crc, digest.md_beats, digest.md_crc,
                     seen.last_seq, report_count, report_crc, update_count, update_crc);
              failures++;
            end
          end
          next_digest++;
        end
        default: begin
          $error("link: beat %0d of unknown kind", i);
          failures++;
        end
      endcase
      previous_kind = beat_kind(beat.user);
    end

    if (complete) begin
      expect_true(record == records.size(), $sformatf("link carried %0d records, journal holds %0d", record, records.size()));
      expect_true(in_interval == 0, $sformatf("last interval closed (%0d records open)", in_interval));
      expect_true(next_digest == next_boundary, $sformatf("%0d digests for %0d boundaries", next_digest, next_boundary));
      expect_true(report_index == reports.size() && update_index == updates.size(),
                  $sformatf("digests cover %0d of %0d reports and %0d of %0d updates", report_index, reports.size(),
                            update_index, updates.size()));
    end
    $display("link: %0d beats, %0d records, %0d boundaries, %0d digests", link.taken.size(), record, next_boundary,
             next_digest);
  endfunction

  // ==========================================================================
  // End of a pair run without failover
  // ==========================================================================
  // The digest CRC against the example values of the specification
  function void check_crc_reference();
    logic [255:0] first, second;
    logic [63:0] crc;
    for (int b = 0; b < 32; b++) begin
      first[255 - 8 * b -: 8] = 8'(b);
      second[255 - 8 * b -: 8] = 8'(b + 32);
    end
    crc = crc64_beat('0, first);
    expect_true(crc == 64'hDFA0_33C2_DE63_807A, $sformatf("testbench CRC of one beat %016h", crc));
    crc = crc64_beat(crc, second);
    expect_true(crc == 64'h30EC_7F7B_5EA3_BD0B, $sformatf("testbench CRC of two beats %016h", crc));
  endfunction

  task read_session_of(hsm_tb_env engine, int session, output logic [127:0] entry, output logic [2:0] flags);
    logic [31:0] word;
    engine.apb.write(REG_SESS_INDEX, session);
    engine.apb.write(REG_SESS_CMD, 1);
    for (int w = 0; w < 4; w++) begin
      engine.apb.read(REG_SESS_DATA0 + 4 * w, word);
      entry[32*w+:32] = word;
    end
    engine.apb.read(REG_SESS_FLAGS, word);
    flags = word[2:0];
  endtask

  // Session entries and flags of the standby equal the primary's
  task compare_sessions();
    int sessions[$] = throttled_list;
    int differ = 0;
    for (int p = 0; p < PORTS; p++) for (int k = 3; k < 8; k++) sessions.push_back(p * 256 + k);
    foreach (sessions[i]) begin
      logic [127:0] primary_entry, standby_entry;
      logic [2:0] primary_flags, standby_flags;
      read_session_of(env, sessions[i], primary_entry, primary_flags);
      read_session_of(standby, sessions[i], standby_entry, standby_flags);
      if (primary_entry !== standby_entry || primary_flags !== standby_flags) begin
        if (differ++ < 5)
          $error("pair: session %0h on the standby %032h flags %03b, primary %032h flags %03b", sessions[i],
                 standby_entry, standby_flags, primary_entry, primary_flags);
        failures++;
      end
    end
  endtask

  task finish_pair(string name, bit expect_compare = 1);
    logic [255:0] primary_records[$];
    logic [255:0] standby_records[$];
    mirror_view_t primary_view, standby_view;
    int records, boundaries, digests;

    check_crc_reference();
    wait_sent();
    env.drain();
    failures += env.check_all();
    env.summary(name);
    wait_link_idle();
    standby.drain();
    compare_sessions();
    standby.move_bursts();
    env.journal.stream(primary_records);
    standby.journal.stream(standby_records);

    check_link_stream(primary_records, env.report_monitor.beats, env.md_monitor.beats, 1, 1);
    records = link.count_kind(LINK_RECORD);
    boundaries = link.count_kind(LINK_BOUNDARY);
    digests = link.count_kind(LINK_DIGEST);

    // Standby outputs and journal
    if (quiet) begin
      expect_true(standby.report_monitor.beats.size() == 0 && standby.md_monitor.beats.size() == 0,
                  $sformatf("QUIET standby published nothing (%0d reports, %0d updates)",
                            standby.report_monitor.beats.size(), standby.md_monitor.beats.size()));
    end else begin
      compare_streams("reports", standby.report_monitor.beats, env.report_monitor.beats);
      compare_streams("market data", standby.md_monitor.beats, env.md_monitor.beats);
    end
    compare_streams("journal", standby_records, primary_records);

    // Published counts: the primary's ports, and what the standby let go
    expect_true(link.published_seen[63:0] == 64'(env.report_monitor.beats.size()) &&
                link.published_seen[127:64] == 64'(env.md_monitor.beats.size()),
                $sformatf("primary published %0d reports and %0d updates, ports took %0d and %0d",
                          link.published_seen[63:0], link.published_seen[127:64], env.report_monitor.beats.size(),
                          env.md_monitor.beats.size()));
    expect_true(back_link.published_seen == link.published_seen,
                $sformatf("standby let %0d reports and %0d updates go, primary published %0d and %0d",
                          back_link.published_seen[63:0], back_link.published_seen[127:64],
                          link.published_seen[63:0], link.published_seen[127:64]));

    // Registers of both engines
    read_mirror(env, primary_view);
    read_mirror(standby, standby_view);
    $display("%s: primary %s", name, view_text(primary_view));
    $display("%s: standby %s", name, view_text(standby_view));
    expect_true(primary_view.status[ST_LINK_ERROR] == 0 && primary_view.status[ST_STARTED] == (records > 0),
                $sformatf("primary MIRROR_STATUS %03h", primary_view.status));
    expect_true(primary_view.records == 64'(records) && primary_view.intervals == 64'(boundaries),
                "primary counted every record and interval sent");
    expect_true(standby_view.status[ST_LINK_ERROR] == 0, $sformatf("no LINK_ERROR (cause %0d)", standby_view.status[3:1]));
    expect_true(standby_view.status[ST_MISMATCH_RPT] == 0 && standby_view.status[ST_MISMATCH_MD] == 0,
                $sformatf("no mismatch (first in interval %0d)", standby_view.fail_interval));
    expect_true(standby_view.status[ST_IN_FLIGHT] == 0 && standby_view.status[ST_HELD] == 0,
                "standby holds nothing at the end");
    expect_true(standby_view.records == 64'(records), "standby released every record");
    expect_true(standby_view.intervals == 64'(boundaries),
                $sformatf("standby closed %0d intervals, %0d boundaries sent", standby_view.intervals, boundaries));
    expect_true(standby_view.compared == 64'(digests) && digests == boundaries,
                $sformatf("standby compared %0d intervals, %0d digests sent", standby_view.compared, digests));
    if (expect_compare) begin
      expect_true(digests > 0 && standby_view.status[ST_COMPARED] == 1 &&
                  standby_view.last_compared == 32'(digests - 1), "last interval compared");
    end
    expect_true(standby_view.discarded == 0 && standby_view.dropped == 0, "nothing discarded or dropped");
    begin
      logic [63:0] released;
      standby.apb.read64(REG_CNT_RELEASED, released);
      expect_true(released == 0, $sformatf("CNT_RELEASED of the standby stays 0 (%0d)", released));
    end
    expect_true(standby_view.next_seq == primary_view.next_seq,
                $sformatf("NEXT_SEQ equal (%0d, %0d)", standby_view.next_seq, primary_view.next_seq));
    failures += link.errors + back_link.errors;
    link.errors = 0;
    back_link.errors = 0;
  endtask

  function void compare_streams(string what, logic [255:0] got[$], logic [255:0] want[$]);
    int shown = 0;
    if (got.size() != want.size()) begin
      $error("pair: standby %s has %0d beats, primary %0d", what, got.size(), want.size());
      failures++;
    end
    for (int i = 0; i < got.size() && i < want.size(); i++)
      if (got[i] !== want[i]) begin
        if (shown++ < 5) $error("pair: standby %s beat %0d differs from the primary's", what, i);
        failures++;
      end
  endfunction

  // ==========================================================================
  // Failover
  // ==========================================================================
  // Software's order: mirror in idle, IN_FLIGHT clear, RUN low, then the mode
  task failover(int new_mode = MODE_PRIMARY, bit expect_error = 0);
    logic [31:0] value;
    wait_link_idle();
    for (int i = 0; i < 1000; i++) begin
      standby.apb.read(REG_MIRROR_STATUS, value);
      if (!value[ST_IN_FLIGHT]) break;
    end
    standby.apb.write(REG_CTRL, 0);
    for (int i = 0; i < 1000; i++) begin
      standby.apb.read(REG_MIRROR_STATUS, value);
      if (!value[ST_IN_FLIGHT]) break;
    end
    standby.apb.read64(REG_CNT_MIR_RECORDS, value);
    mirrored_records = int'(value);
    standby_reports_before = standby.report_monitor.beats.size();
    standby_updates_before = standby.md_monitor.beats.size();
    back_records_before = back_link.count_kind(LINK_RECORD);
    standby.apb.write(REG_MIRROR_CTRL, mirror_ctrl(new_mode, 0, interval_log2), expect_error);
    if (expect_error) return;
    standby.apb.read(REG_MIRROR_CTRL, value);
    expect_true(value == mirror_ctrl(new_mode, 0, interval_log2),
                $sformatf("MIRROR_CTRL %08h after failover, QUIET clear, INTERVAL kept", value));
    wait_standby_idle();
    standby.apb.write(REG_CTRL, 1);
    traffic.env = standby;
    if (traffic.clock_ns < now_ns() + 300) traffic.clock_ns = now_ns() + 300;
  endtask

  function int record_index(hsm_tb_sequencer_model model, logic [255:0] raw, int n);
    msg_t record = raw;
    if (record.injected && model.by_record.exists(n)) return model.by_record[n];
    if (model.by_client.exists(record.client_id)) return model.by_client[record.client_id];
    return -1;
  endfunction

  // Outputs of both engines against the model continued across failover:
  // the old primary's handshakes, the new primary's session state rebuilt from
  // the mirrored records only, then the new primary's own handshakes
  task check_failover(string name, bit primary_intact);
    hsm_tb_sequencer_model model = env.sequencer;
    logic [255:0] old_records[$];
    logic [255:0] new_records[$];
    logic [255:0] mirrored[$];
    int old_count, order[$];
    bit late[$];
    key_t frontier = '0;
    logic [63:0] frontier_ts = '0;
    logic [63:0] gate;

    wait_sent();
    standby.drain();
    env.move_bursts();
    standby.move_bursts();
    if (primary_intact) env.journal.stream(old_records);
    standby.journal.stream(new_records);
    foreach (link.delivered[i]) if (beat_kind(link.delivered[i].user) == LINK_RECORD) mirrored.push_back(link.delivered[i].data);

    // Mirrored records: what the standby journaled first, and a prefix of
    // what the old primary journaled
    expect_true(mirrored_records == mirrored.size(),
                $sformatf("standby took %0d records, link delivered %0d", mirrored_records, mirrored.size()));
    expect_true(new_records.size() >= mirrored.size(), "standby journaled every mirrored record");
    for (int n = 0; n < mirrored.size() && n < new_records.size(); n++)
      if (new_records[n] !== mirrored[n]) begin
        $error("failover: standby journal record %0d differs from the mirrored record", n);
        failures++;
        break;
      end
    if (primary_intact) begin
      expect_true(old_records.size() >= mirrored.size(), "old primary journaled every mirrored record");
      for (int n = 0; n < mirrored.size() && n < old_records.size(); n++)
        if (old_records[n] !== mirrored[n]) begin
          $error("failover: old primary journal record %0d differs from the mirrored record", n);
          failures++;
          break;
        end
    end

    // Nothing published by the old primary lacks a record on the link
    gate = env.config_.seq_base + 64'(link.records_taken);
    foreach (env.report_monitor.beats[i])
      if (!seq_earlier(env.report_monitor.beats[i][127:64], gate)) begin
        $error("failover: old primary published a report of %0d, only %0d records taken on mirror out",
               env.report_monitor.beats[i][127:64], link.records_taken);
        failures++;
        break;
      end
    foreach (env.md_monitor.beats[i])
      if (!seq_earlier(env.md_monitor.beats[i][127:64], gate)) begin
        $error("failover: old primary published an update of %0d, only %0d records taken on mirror out",
               env.md_monitor.beats[i][127:64], link.records_taken);
        failures++;
        break;
      end

    // Old primary's handshakes, then session state from mirrored records
    model.reset(1);
    foreach (env.ports[p]) model.replay_port(p, env.ports[p].log, mirrored);
    old_count = model.queued.size();
    for (int s = 0; s < 4096; s++) begin
      model.configured[s] = env.config_.sess_configured[s];
      model.enabled[s]    = env.config_.sess_enabled[s];
      model.killed[s]     = env.config_.sess_killed[s];
      model.interval[s]   = env.config_.sess_interval[s];
      model.depth[s]      = env.config_.sess_depth[s];
      model.tat[s]        = env.config_.sess_tat[s];
    end
    foreach (model.watermark[p]) model.watermark[p] = 0;
    foreach (mirrored[n]) begin
      int index = record_index(model, mirrored[n], n);
      queued_t item;
      if (index < 0) begin
        $error("failover: mirrored record %0d matches no message sent", n);
        failures++;
        continue;
      end
      item = model.queued[index];
      if (item.verdict == R_ACCEPTED) begin
        if (item.injected) begin
          model.killed[item.msg.order_id[11:0]] = 1;
        end else begin
          if (model.interval[item.msg.session] != 0) void'(model.take_token(item.msg.session, item.msg.timestamp));
          if (item.msg.kind == MSG_CONTROL && item.msg.action == ACTION_KILL) model.killed[item.msg.order_id[11:0]] = 1;
        end
      end
      if (item.key_ts > model.watermark[item.port]) model.watermark[item.port] = item.key_ts;
      if (n == 0 || item.key > frontier) begin
        frontier = item.key;
        frontier_ts = item.key_ts;
      end
    end
    foreach (model.watermark[p]) if (frontier_ts > model.watermark[p]) model.watermark[p] = frontier_ts;

    // New primary's handshakes
    foreach (standby.ports[p]) foreach (standby.ports[p].log[i]) void'(model.ingress(standby.ports[p].log[i]));
    old_queued = old_count;
    model.check_release(new_records, order, late, 0);
    late_new = 0;
    foreach (order[n]) if (order[n] >= old_count && late[n]) late_new++;
    for (int i = old_count; i < model.queued.size(); i++)
      if (!model.queued[i].released) begin
        $error("failover: client %0h sent to the new primary never released", model.queued[i].msg.client_id);
        failures++;
      end
    expect_true(order.size() == new_records.size(), "every new primary record matched a message");

    // Book over the whole stream, then both engines' beats against it
    env.book.reset();
    foreach (order[n]) begin
      queued_t item = model.queued[order[n]];
      env.book.process(item.msg, item.verdict, item.firm, item.priv_firm, 64'(env.config_.seq_base + n), late[n]);
    end
    env.book.check_all();
    check_continued("reports", env.report_monitor.beats, standby.report_monitor.beats, standby_reports_before,
                    env.book.reports);
    check_continued("market data", env.md_monitor.beats, standby.md_monitor.beats, standby_updates_before,
                    env.book.updates);

    // The new primary sends its own records on mirror out
    begin
      int n = mirrored.size();
      int records = 0;
      for (int i = 0; i < back_link.taken.size(); i++) if (beat_kind(back_link.taken[i].user) == LINK_RECORD) begin
        if (records++ < back_records_before) continue;
        if (n >= new_records.size() || back_link.taken[i].data !== new_records[n]) begin
          $error("failover: new primary's mirror record %0d differs from its journal", n);
          failures++;
          break;
        end
        n++;
      end
      expect_true(n == new_records.size(), $sformatf("new primary sent %0d of its %0d records on mirror out",
                                                    n - mirrored.size(), new_records.size() - mirrored.size()));
    end
    failures += model.errors + env.book.errors + env.journal.errors + standby.journal.errors + link.errors +
                back_link.errors;
    model.errors = 0;
    env.book.errors = 0;
    link.errors = 0;
    back_link.errors = 0;
    $display("%s: %0d records mirrored, %0d released in all, old primary published %0d reports and %0d updates, new primary %0d and %0d",
             name, mirrored.size(), new_records.size(), env.report_monitor.beats.size(), env.md_monitor.beats.size(),
             standby.report_monitor.beats.size(), standby.md_monitor.beats.size());
  endtask

  // The old primary's beats are the model's first ones; the new primary's
  // start at or below where the old one stopped and run to the model's end
  function void check_continued(string what, logic [255:0] old_beats[$], logic [255:0] new_beats[$], int new_before,
                                logic [255:0] expected[$]);
    int first;
    int shown = 0;
    for (int i = 0; i < old_beats.size(); i++)
      if (i >= expected.size() || old_beats[i] !== expected[i]) begin
        $error("failover: old primary %s beat %0d differs from the model", what, i);
        failures++;
        break;
      end
    if (quiet) expect_true(new_before == 0, $sformatf("QUIET standby published no %s before failover (%0d)", what, new_before));
    if (new_beats.size() == 0) begin
      expect_true(old_beats.size() == expected.size(),
                  $sformatf("%s: old primary published %0d of %0d and the new one none", what, old_beats.size(),
                            expected.size()));
      return;
    end
    first = int'(new_beats[0][63:0]);
    expect_true(first <= old_beats.size(), $sformatf("%s: new primary starts at channel beat %0d, old stopped at %0d",
                                                     what, first, old_beats.size()));
    if (!quiet) expect_true(first == 0, $sformatf("%s: standby published from the first beat", what));
    for (int i = 0; i < new_beats.size(); i++)
      if (first + i >= expected.size() || new_beats[i] !== expected[first + i]) begin
        if (shown++ < 5) $error("failover: new primary %s beat %0d (channel %0d) differs from the model", what, i,
                                first + i);
        failures++;
      end
    expect_true(first + new_beats.size() == expected.size(),
                $sformatf("%s: new primary published up to %0d of %0d", what, first + new_beats.size(), expected.size()));
  endfunction
endclass
