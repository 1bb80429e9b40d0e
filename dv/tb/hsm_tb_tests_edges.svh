// ============================================================================
// hsm_tb_tests_edges.svh : sequence wrap, reset and register edge tests
// ============================================================================

localparam int MIRROR_CTRL_ADDRESS = 12'h0C0;
localparam int MIRROR_IDLE_ADDRESS = 12'h0C4;
localparam int MIRROR_RECORDS_ADDRESS = 12'h140;
localparam int PORT_COUNTERS_ADDRESS = 12'h200;

localparam int MIRROR_MODE_OFF     = 0;
localparam int MIRROR_MODE_PRIMARY = 1;

class hsm_tb_tests_edges extends hsm_tb_tests;

  // Sequence number segments: release n of segment s takes
  // segment_base[s] + n - segment_release[s]
  int          segment_release[$];
  logic [63:0] segment_base[$];
  int          segment_report[$];

  function new(hsm_tb_env env, bit [63:0] seed);
    super.new(env, seed);
  endfunction

  // ==========================================================================
  // Helpers
  // ==========================================================================
  function logic [31:0] mirror_setting(int mode, int interval_log2);
    return {19'd0, 5'(interval_log2), 3'd0, 1'b0, 2'd0, 2'(mode)};
  endfunction

  task read_next_seq(output logic [63:0] value);
    env.apb.read64(REG_NEXT_SEQ_LO, value);
  endtask

  task expect_next_seq(logic [63:0] expected, string what);
    logic [63:0] value;
    read_next_seq(value);
    expect_true(value == expected, $sformatf("%s: NEXT_SEQ %016h, expected %016h", what, value, expected));
  endtask

  // Resting adds on one port, one beat about every cycle
  task resting_adds(int count, int port, int instrument, bit side = 0);
    int session = port * 256 + 2;
    traffic.gap_max_ns = 2;
    for (int i = 0; i < count; i++) begin
      int level = side ? 140 + (i % 9) : 100 - (i % 9);
      traffic.send(traffic.add(session, instrument, side, traffic.base(instrument) + level, 10 + i), port, 0);
    end
  endtask

  task stop_engine();
    env.apb.write(REG_CTRL, 0);
    wait_idle();
  endtask

  // --------------------------------------------------------------------------
  // Segmented check
  // --------------------------------------------------------------------------
  // Called while stopped and drained: the next release takes base
  task start_segment(logic [63:0] base);
    env.move_bursts();
    segment_release.push_back(int'(env.journal.next_free));
    segment_base.push_back(base);
    segment_report.push_back(env.report_monitor.beats.size());
  endtask

  function logic [63:0] segment_seq(int n);
    int s = 0;
    for (int k = 0; k < segment_release.size(); k++) if (segment_release[k] <= n) s = k;
    return segment_base[s] + 64'(n - segment_release[s]);
  endfunction

  // As the environment's check, with the sequence number of every release
  // taken from its segment
  function int check_segments(string name);
    logic [255:0] records[$];
    longint release_cycles[$];
    longint first_cycle[int];
    env.move_bursts();
    env.journal.stream(records);
    env.sequencer.reset(1);
    foreach (env.ports[p]) env.sequencer.replay_port(p, env.ports[p].log, records);
    env.sequencer.check_release(records, env.released, env.released_late);

    foreach (env.report_monitor.beats[i]) begin
      report_t report = env.report_monitor.beats[i];
      int s = 0;
      int n;
      for (int k = 0; k < segment_report.size(); k++) if (segment_report[k] <= i) s = k;
      n = segment_release[s] + int'(report.global_seq - segment_base[s]);
      if (!first_cycle.exists(n)) first_cycle[n] = env.report_monitor.cycles[i];
    end
    foreach (env.released[n]) release_cycles.push_back(first_cycle.exists(n) ? first_cycle[n] : 64'h7FFF_FFFF_FFFF_FFFF);
    env.sequencer.mark_late_candidates(env.released, release_cycles);
    env.sequencer.check_late(env.released, env.released_late);

    env.book.reset();
    foreach (env.released[n]) begin
      queued_t item = env.sequencer.queued[env.released[n]];
      env.book.process(item.msg, item.verdict, item.firm, item.priv_firm, segment_seq(n), env.released_late[n]);
    end
    env.book.check_all();
    env.compare_outputs();
    env.summary(name);
    return env.errors + env.sequencer.errors + env.book.errors + env.journal.errors;
  endfunction

  // ==========================================================================
  // Sequence numbers across 2^64, PRIMARY with mirror out always ready
  // ==========================================================================
  task seq_wrap_primary();
    logic [63:0] records;
    env.config_.seq_base = longint'(64'hFFFF_FFFF_FFFF_FFF8);
    env.config_.hold_window = 60;
    env.standard_tables();
    traffic.sessions_per_port = 8;
    traffic.instruments = 64;
    env.reset_engine();
    env.configure(0);
    env.apb.write(MIRROR_IDLE_ADDRESS, 16);
    env.apb.write(MIRROR_CTRL_ADDRESS, mirror_setting(MIRROR_MODE_PRIMARY, 2));
    env.apb.write(REG_CTRL, 1);
    traffic.restart(now_ns() + 300, seed, seed ^ 64'hA5A5);

    resting_adds(24, 3, 5);
    traffic.heartbeats_all();
    wait_sent(200_000);
    finish_check("seq_wrap_primary");
    expect_true(env.report_monitor.beats.size() == 24 && env.md_monitor.beats.size() == 24,
                $sformatf("24 reports and 24 updates across the wrap (%0d, %0d)", env.report_monitor.beats.size(),
                          env.md_monitor.beats.size()));
    expect_next_seq(64'd16, "after 24 releases from 2^64 - 8");
    env.apb.read64(MIRROR_RECORDS_ADDRESS, records);
    expect_true(records == 64'd24, $sformatf("CNT_MIR_RECORDS %0d, 24 records queued for mirror out", records));
  endtask

  // ==========================================================================
  // Sequence numbers across 2^64 in OFF, then a lower SEQ_BASE while stopped
  // ==========================================================================
  task seq_wrap_off();
    logic [63:0] second_base = 64'hFFFF_FFFF_FFFF_FFFA;
    env.config_.seq_base = longint'(64'hFFFF_FFFF_FFFF_FFFC);
    begin_test(60);
    segment_release.delete();
    segment_base.delete();
    segment_report.delete();
    start_segment(64'(env.config_.seq_base));

    // First segment wraps after four releases
    resting_adds(8, 4, 9);
    traffic.heartbeats_all();
    wait_sent(200_000);
    env.drain();
    expect_next_seq(64'd4, "after 8 releases from 2^64 - 4");

    // Lower base loaded while stopped, then a second wrap
    stop_engine();
    start_segment(second_base);
    env.apb.write(REG_SEQ_BASE_LO, second_base[31:0]);
    env.apb.write(REG_SEQ_BASE_HI, second_base[63:32]);
    expect_next_seq(second_base, "after the load of 2^64 - 6");
    env.apb.write(REG_CTRL, 1);
    resting_adds(8, 4, 9, 1);
    traffic.send(traffic.add(4 * 256 + 3, 9, 0, traffic.base(9) + 145, 25), 4, 0);
    traffic.heartbeats_all();
    wait_sent(200_000);
    env.drain();
    failures += check_segments("seq_wrap_off");
    expect_next_seq(64'd3, "after 9 releases from 2^64 - 6");
    expect_true(env.report_monitor.beats.size() > 18 && env.md_monitor.beats.size() > 17,
                $sformatf("both segments published (%0d reports, %0d updates)", env.report_monitor.beats.size(),
                          env.md_monitor.beats.size()));
  endtask

  // ==========================================================================
  // SEQ_BASE written while running, then loaded again while stopped
  // ==========================================================================
  task seq_base_writes();
    logic [31:0] value;
    env.config_.seq_base = 1000;
    begin_test(60);
    segment_release.delete();
    segment_base.delete();
    segment_report.delete();
    start_segment(64'd1000);
    expect_next_seq(64'd1000, "SEQ_BASE 1000 loaded while stopped");

    resting_adds(6, 2, 3);
    traffic.heartbeats_all();
    wait_sent(200_000);
    env.drain();
    expect_next_seq(64'd1006, "after 6 releases");

    // A write with RUN high changes the register only
    env.apb.write(REG_SEQ_BASE_LO, 77);
    env.apb.write(REG_SEQ_BASE_HI, 1);
    env.apb.read(REG_SEQ_BASE_LO, value);
    expect_true(value == 77, $sformatf("SEQ_BASE_LO reads %0d after a write while running", value));
    env.apb.read(REG_SEQ_BASE_HI, value);
    expect_true(value == 1, $sformatf("SEQ_BASE_HI reads %0d after a write while running", value));
    expect_next_seq(64'd1006, "SEQ_BASE write while running loads nothing");
    resting_adds(6, 2, 3, 1);
    traffic.send(traffic.add(2 * 256 + 4, 3, 0, traffic.base(3) + 150, 30), 2, 0);
    traffic.heartbeats_all();
    wait_sent(200_000);
    env.drain();
    expect_next_seq(64'd1013, "after 7 more releases");

    // Stopped: the HI write loads {HI, LO}, with LO from the running write
    stop_engine();
    start_segment(64'd77);
    env.apb.write(REG_SEQ_BASE_HI, 0);
    expect_next_seq(64'd77, "SEQ_BASE_HI 0 written while stopped loads 77");
    env.apb.write(REG_CTRL, 1);
    traffic.gap_max_ns = 12;
    for (int i = 0; i < 300; i++) traffic.random_message();
    traffic.heartbeats_all();
    wait_sent(400_000);
    env.drain();
    failures += check_segments("seq_base_writes");
    expect_next_seq(64'(77 + env.released.size() - 13), "after the third segment");
  endtask

  // ==========================================================================
  // PREADY in reset, an access in the first cycle after it
  // ==========================================================================
  // rst_n low with pready high in the same cycle, from the clocking samples
  int pready_in_reset;

  task watch_pready();
    forever begin
      @(env.apb_vif.requester_cb);
      if (env.sys.monitor_cb.rst_n === 1'b0 && env.apb_vif.requester_cb.pready !== 1'b0) begin
        if (pready_in_reset++ < 5) $error("apb: pready %b in a cycle with rst_n low", env.apb_vif.requester_cb.pready);
      end
    end
  endtask

  // Setup, then rst_n falls in the access cycle in which PREADY would rise
  task access_into_reset(string what, bit write, int address, logic [31:0] data, int wait_states, int reset_cycles);
    logic [31:0] value;
    int waited = 0;
    env.apb_vif.requester_cb.psel    <= 1'b1;
    env.apb_vif.requester_cb.penable <= 1'b0;
    env.apb_vif.requester_cb.pwrite  <= write;
    env.apb_vif.requester_cb.paddr   <= 12'(address);
    env.apb_vif.requester_cb.pwdata  <= data;
    env.apb_vif.requester_cb.pstrb   <= write ? 4'hF : 4'h0;
    env.apb_vif.requester_cb.pprot   <= '0;
    @(env.apb_vif.requester_cb);
    env.apb_vif.requester_cb.penable <= 1'b1;
    repeat (wait_states) begin
      @(env.apb_vif.requester_cb);
      expect_true(env.apb_vif.requester_cb.pready === 1'b0, $sformatf("%s: wait state before the reset", what));
    end

    // Access held through the reset
    env.sys.drive_cb.rst_n <= 1'b0;
    for (int c = 0; c < reset_cycles; c++) begin
      @(env.apb_vif.requester_cb);
      expect_true(env.apb_vif.requester_cb.pready === 1'b0,
                  $sformatf("%s: pready %b in reset cycle %0d of %0d with psel and penable high", what,
                            env.apb_vif.requester_cb.pready, c, reset_cycles));
    end

    // First cycle after reset: setup of an ID read
    env.sys.drive_cb.rst_n <= 1'b1;
    env.apb_vif.requester_cb.psel    <= 1'b1;
    env.apb_vif.requester_cb.penable <= 1'b0;
    env.apb_vif.requester_cb.pwrite  <= 1'b0;
    env.apb_vif.requester_cb.paddr   <= 12'(REG_ID);
    env.apb_vif.requester_cb.pstrb   <= 4'h0;
    @(env.apb_vif.requester_cb);
    env.apb_vif.requester_cb.penable <= 1'b1;
    do begin
      @(env.apb_vif.requester_cb);
      waited++;
    end while (env.apb_vif.requester_cb.pready !== 1'b1 && waited < 100);
    value = env.apb_vif.requester_cb.prdata;
    env.apb.idle();
    expect_true(value == ID_VALUE && waited == 2 && env.apb_vif.requester_cb.pslverr === 1'b0,
                $sformatf("%s: ID read in the first cycle after reset gave %08h after %0d access cycles", what, value,
                          waited));

    // The interrupted write left nothing behind
    env.apb.read(REG_HOLD_WINDOW, value);
    expect_true(value == 0, $sformatf("%s: HOLD_WINDOW %0d after reset", what, value));
    env.apb.read(MIRROR_IDLE_ADDRESS, value);
    expect_true(value == 64, $sformatf("%s: MIRROR_IDLE %0d after reset", what, value));
    foreach (env.ports[p]) env.ports[p].flush();
    env.dram.reset();
    env.clear_state();
  endtask

  task apb_reset_pready();
    logic power_up_pready = env.apb_vif.pready;
    logic power_up_reset = env.sys.rst_n;
    string names[4] = '{"HOLD_WINDOW write", "read", "write at 0x200", "refused MIRROR_IDLE write"};
    bit writes[4] = '{1, 0, 1, 1};
    int addresses[4] = '{REG_HOLD_WINDOW, REG_MAX_QUANTITY, PORT_COUNTERS_ADDRESS, MIRROR_IDLE_ADDRESS};
    logic [31:0] values[4] = '{32'd4000, 32'd0, 32'd5, 32'd2};
    int wait_states[4] = '{0, 1, 1, 0};

    // First cycle of the first reset, before any clock edge has acted
    expect_true(power_up_reset === 1'b0, "rst_n low from power-up");
    expect_true(power_up_pready === 1'b0, $sformatf("pready %b in the first cycle of the power-up reset", power_up_pready));
    fork
      watch_pready();
    join_none

    begin_test(60);
    for (int k = 0; k < 4; k++)
      for (int cycles = 1; cycles <= 3; cycles++) begin
        env.apb.write(REG_HOLD_WINDOW, 17);
        access_into_reset($sformatf("%s, %0d reset cycles", names[k], cycles), writes[k], addresses[k], values[k],
                          wait_states[k], cycles);
      end

    // Engine loaded again and checked
    env.configure();
    traffic.restart(now_ns() + 300, seed ^ 3, seed ^ 5, 64'h20_0000);
    for (int i = 0; i < 400; i++) traffic.random_message();
    traffic.heartbeats_all();
    wait_sent(400_000);
    finish_check("apb_reset_pready");
    expect_true(pready_in_reset == 0, $sformatf("pready low in every cycle with rst_n low (%0d cycles high)",
                                                pready_in_reset));
  endtask

  // ==========================================================================
  // Uncross, idle, a one-cycle reset, tables again and traffic
  // ==========================================================================
  task auction_reset_hold();
    logic [31:0] value;
    int instrument = 6;
    begin_test(60);
    traffic.gap_max_ns = 8;
    traffic.send(traffic.control(0, ACTION_PHASE, instrument, 0, PHASE_PREOPEN), 0);
    traffic.send(traffic.add(1 * 256 + 2, instrument, 0, traffic.base(instrument) + 130, 5), 1);
    traffic.send(traffic.add(2 * 256 + 2, instrument, 1, traffic.base(instrument) + 120, 3), 2);
    traffic.send(traffic.control(0, ACTION_PHASE, instrument, 0, PHASE_OPEN), 0);
    traffic.heartbeats_all();
    wait_sent(200_000);
    finish_check("auction_reset_hold uncross");
    expect_true(env.book.uncross_count == 1 && env.book.uncross_volume == 3,
                $sformatf("one uncross of 3 (%0d uncrosses, volume %0d)", env.book.uncross_count,
                          env.book.uncross_volume));
    env.wait_cycles(200);

    // One cycle of reset on an idle engine
    env.sys.drive_cb.rst_n <= 1'b0;
    @(env.sys.monitor_cb);
    env.sys.drive_cb.rst_n <= 1'b1;
    foreach (env.ports[p]) env.ports[p].flush();
    env.dram.reset();
    env.clear_state();
    env.apb.read(REG_ID, value);
    expect_true(value == ID_VALUE, "ID read in the first cycle after a one-cycle reset");

    env.configure();
    traffic.restart(now_ns() + 300, seed ^ 11, seed ^ 13, 64'h30_0000);
    traffic.send(traffic.add(1 * 256 + 2, instrument, 0, traffic.base(instrument) + 130, 5), 1);
    traffic.send(traffic.add(2 * 256 + 2, instrument, 1, traffic.base(instrument) + 120, 3), 2);
    for (int i = 0; i < 400; i++) traffic.random_message();
    traffic.heartbeats_all();
    wait_sent(400_000);
    finish_check("auction_reset_hold");
  endtask

  // --------------------------------------------------------------------------
  // Dispatch
  // --------------------------------------------------------------------------
  virtual task run(string name);
    case (name)
      "seq_wrap_primary":   seq_wrap_primary();
      "seq_wrap_off":       seq_wrap_off();
      "seq_base_writes":    seq_base_writes();
      "apb_reset_pready":   apb_reset_pready();
      "auction_reset_hold": auction_reset_hold();
      default: begin
        $error("unknown test %s", name);
        failures++;
      end
    endcase
  endtask
endclass
