// ============================================================================
// hsm_tb_tests_idle.svh : idle hold of the waived buses
// ============================================================================

class hsm_tb_tests_idle extends hsm_tb_tests_timing;

  localparam int IDLE_OFF_LANE = 2;
  localparam int IDLE_INSTRUMENTS = 48;
  localparam int IDLE_OFF_INSTRUMENTS = 16;
  localparam int IDLE_OFF_ADDS = 12;

  function new(hsm_tb_env env, bit [63:0] seed);
    super.new(env, seed);
  endfunction

  // ==========================================================================
  // Idle cycle counts
  // ==========================================================================

  // Every idle checker whose path contains part must exist and must have
  // compared its bus in at least one cycle
  function void expect_idle_checked(string name, string part, string where);
    int checkers = hsm_hold_stats_pkg::checkers(part);
    int unchecked = hsm_hold_stats_pkg::unchecked(part);
    $display("%s: %0d idle hold checkers %s, %0d with no idle cycle, fewest %0d cycles checked", name,
             checkers, where, unchecked, checkers > 0 ? hsm_hold_stats_pkg::fewest(part) : 0);
    if (unchecked > 0 || $test$plusargs("IDLE_LIST")) hsm_hold_stats_pkg::print(part);
    expect_true(checkers > 0, $sformatf("idle hold checkers bound %s", where));
    expect_true(checkers > 0 && unchecked == 0, $sformatf("every idle hold checker %s saw an idle cycle", where));
  endfunction

  // ==========================================================================
  // Heartbeats only
  // ==========================================================================

  // The counts cover the heartbeat window alone, because the set-up keeps
  // the lane busy. The netlist run of the same test has no bound checkers.
  task idle_heartbeats();
    super.run("activity_heartbeats");
    if ($test$plusargs("FLOP_ACTIVITY")) begin
      $display("activity_heartbeats: idle hold not checked in this run, it needs the RTL checkers");
    end else begin
      hsm_hold_stats_pkg::cycles = hold_in_window;
      expect_idle_checked("activity_heartbeats", "", "in the engine");
      expect_idle_checked("activity_heartbeats", "u_idle_implied", "of the implied unit");
      expect_true(hsm_hold_stats_pkg::checkers("u_idle_implied") > 0 &&
                  hsm_hold_stats_pkg::fewest("u_idle_implied") == activity_window,
                  $sformatf("implied unit idle in all %0d cycles of the window", activity_window));
    end
  endtask

  // ==========================================================================
  // A disabled lane beside working lanes
  // ==========================================================================

  // Instruments 0 to 47 sit on the enabled lanes, 48 to 63 on the disabled
  // one. Random traffic names only the first group.
  task idle_lane_disabled();
    int messages = 2000;
    int spacing;
    int off_adds = 0;
    int enabled_lanes[$];
    int lanes = env.config_.num_lanes;
    void'($value$plusargs("MESSAGES=%d", messages));
    spacing = messages / IDLE_OFF_ADDS > 8 ? messages / IDLE_OFF_ADDS : 8;

    for (int l = 0; l < lanes; l++) if (l != IDLE_OFF_LANE) enabled_lanes.push_back(l);
    env.standard_tables(8, 0);
    for (int i = 0; i < IDLE_INSTRUMENTS + IDLE_OFF_INSTRUMENTS; i++) begin
      int base = 1000 + 400 * i - 20000;
      bit off = i >= IDLE_INSTRUMENTS;
      int lane = off ? IDLE_OFF_LANE : enabled_lanes[i % enabled_lanes.size()];
      int local_index = off ? i - IDLE_INSTRUMENTS : i / enabled_lanes.size();
      env.config_.add_instrument(i, lane, local_index, base, base + 128, PHASE_OPEN);
    end
    env.config_.lane_enabled[IDLE_OFF_LANE] = 0;
    begin_test(300, 8, IDLE_INSTRUMENTS, 0);

    traffic.skew_max_ns = 150;
    env.report_monitor.ready_percent = 80;
    env.md_monitor.ready_percent = 80;
    env.dram.aw_ready_percent = 80;
    env.dram.w_ready_percent = 85;
    for (int i = 0; i < messages; i++) begin
      traffic.random_message();
      if (i % spacing == 7) begin
        int instrument = IDLE_INSTRUMENTS + traffic.random.below(IDLE_OFF_INSTRUMENTS);
        int port = traffic.random.below(PORTS);
        traffic.send(traffic.add(traffic.pick_session(port), instrument, traffic.random.chance(50),
                                 traffic.base(instrument) + 128, 10), port);
        off_adds++;
      end
      if (i % 64 == 63) traffic.heartbeats_all();
      if (i % 256 == 255) wait_sent();
    end
    traffic.heartbeats_all();
    wait_sent();
    finish_check("idle_lane_disabled");

    expect_true(lanes == 4, "test built with four lanes");
    expect_true(env.book.fill_count > messages / 50, $sformatf("fills on the enabled lanes (%0d)",
                                                                 env.book.fill_count));
    expect_true(off_adds > 0 && env.book.reject_count[R_LANE_DISABLED] >= off_adds,
                $sformatf("adds for the disabled lane rejected (%0d)", env.book.reject_count[R_LANE_DISABLED]));
    expect_idle_checked("idle_lane_disabled", $sformatf("g_lane[%0d].", IDLE_OFF_LANE),
                        $sformatf("on lane %0d", IDLE_OFF_LANE));
    foreach (enabled_lanes[n]) begin
      string part = $sformatf("g_lane[%0d].", enabled_lanes[n]);
      $display("idle_lane_disabled: lane %0d enabled, %0d idle hold checkers, fewest %0d cycles checked",
               enabled_lanes[n], hsm_hold_stats_pkg::checkers(part), hsm_hold_stats_pkg::fewest(part));
    end
  endtask

  // --------------------------------------------------------------------------
  // Dispatch
  // --------------------------------------------------------------------------
  virtual task run(string name);
    case (name)
      "activity_heartbeats": idle_heartbeats();
      "idle_lane_disabled":  idle_lane_disabled();
      default:               super.run(name);
    endcase
  endtask
endclass
