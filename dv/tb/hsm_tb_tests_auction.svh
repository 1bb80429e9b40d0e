// ============================================================================
// hsm_tb_tests_auction.svh : top-level tests of the uncross
// ============================================================================

class hsm_tb_tests_auction extends hsm_tb_tests;

  // Sessions on three ports, of three firms
  localparam int BUYER  = 0 * 256 + 2;
  localparam int SELLER = 1 * 256 + 2;
  localparam int THIRD  = 2 * 256 + 3;

  function new(hsm_tb_env env, bit [63:0] seed);
    super.new(env, seed);
  endfunction

  // --------------------------------------------------------------------------
  // Helpers
  // --------------------------------------------------------------------------
  function void call_tables(int instruments = 64, int phase = PHASE_PREOPEN);
    env.standard_tables(8, instruments, phase);
  endfunction

  task bid(int instrument, int level, int quantity, int display = 0, int session = BUYER, int stp = STP_NONE);
    traffic.send(traffic.add(session, instrument, 0, traffic.base(instrument) + level, quantity, TIF_REST, 0, 0, stp,
                             display), session / 256);
  endtask

  task offer(int instrument, int level, int quantity, int display = 0, int session = SELLER, int stp = STP_NONE);
    traffic.send(traffic.add(session, instrument, 1, traffic.base(instrument) + level, quantity, TIF_REST, 0, 0, stp,
                             display), session / 256);
  endtask

  task set_phase(int instrument, int phase, bit all = 0);
    traffic.send(traffic.control(0, ACTION_PHASE, instrument, all, phase), 0);
  endtask

  task set_reference(int instrument, int price);
    traffic.send(traffic.control(0, ACTION_REFERENCE, instrument, 0, 0, price), 0);
  endtask

  // The shadow book has seen every message sent so far, so it tells what
  // the next open of an instrument will pick, and the test states its case with it
  function int planned_level(int instrument);
    int level;
    longint volume, imbalance;
    bit surplus;
    traffic.shadow_book.uncross_price(instrument, level, volume, imbalance, surplus);
    return level;
  endfunction

  function void expect_level(int instrument, int level, string what);
    int planned = planned_level(instrument);
    expect_true(planned == level, $sformatf("%s: instrument %0d uncrosses at level %0d (stimulus plans %0d)", what,
                                            instrument, level, planned));
  endfunction

  // Auction updates and uncross fills that the model published
  function int auction_count(bit with_volume);
    int count = 0;
    foreach (env.book.updates[i])
      if (env.book.updates[i].kind == MD_AUCTION && (env.book.updates[i].quantity != 0) == with_volume) count++;
    return count;
  endfunction

  function int uncross_fills();
    int count = 0;
    foreach (env.book.updates[i]) if (env.book.updates[i].kind == MD_TRADE && env.book.updates[i].auction) count++;
    return count;
  endfunction

  // Uncrosses with volume in the stimulus's own shadow book
  function int shadow_auction_count();
    int count = 0;
    foreach (traffic.shadow_book.updates[i])
      if (traffic.shadow_book.updates[i].kind == MD_AUCTION && traffic.shadow_book.updates[i].quantity != 0) count++;
    return count;
  endfunction

  function void expect_uncrossed(int with_volume, int without_volume, string what);
    expect_true(auction_count(1) == with_volume && auction_count(0) == without_volume,
                $sformatf("%s: %0d uncrosses with volume, %0d without (expected %0d, %0d)", what, auction_count(1),
                          auction_count(0), with_volume, without_volume));
  endfunction

  function void expect_not_crossed(int first, int last);
    for (int i = first; i <= last; i++) begin
      int best_bid = env.book.best_level(i, 0);
      int best_offer = env.book.best_level(i, 1);
      if (env.book.phase[i] == PHASE_OPEN && best_bid >= 0 && best_offer >= 0)
        expect_true(best_bid < best_offer, $sformatf("instrument %0d not crossed after the open", i));
    end
  endfunction

  // --------------------------------------------------------------------------
  // Two opens, a halt, an all-instruments close and reopen
  // --------------------------------------------------------------------------
  task auction();
    int a = 2;
    int b = 1 * 256 + 2;
    env.standard_tables();
    env.config_.add_instrument(40, 0, 40, 0, 128, PHASE_PREOPEN);
    env.config_.add_instrument(41, 0, 41, 0, 128, PHASE_PREOPEN);
    begin_test(60, 8, 64, 0);
    traffic.gap_max_ns = 20;
    traffic.send(traffic.add(a, 40, 0, 130, 30), 0);
    traffic.send(traffic.add(a, 40, 0, 128, 20), 0);
    traffic.send(traffic.add(b, 40, 1, 126, 25), 1);
    traffic.send(traffic.add(b, 40, 1, 129, 40), 1);
    traffic.send(traffic.add(a, 41, 0, 100, 30), 0);
    traffic.send(traffic.add(b, 41, 1, 140, 30), 1);
    expect_level(40, 129, "volume and imbalance tie, reference 128");
    traffic.send(traffic.control(0, ACTION_PHASE, 40, 0, PHASE_OPEN), 0);
    traffic.send(traffic.control(0, ACTION_PHASE, 41, 0, PHASE_OPEN), 0);
    traffic.send(traffic.control(0, ACTION_PHASE, 41, 0, PHASE_HALTED), 0);
    traffic.send(traffic.control(0, ACTION_PHASE, 0, 1, PHASE_CLOSED), 0);
    traffic.send(traffic.control(0, ACTION_PHASE, 0, 1, PHASE_OPEN), 0);
    wait_sent();
    finish_check("auction");
    expect_uncrossed(1, 65, "auction");
  endtask

  // --------------------------------------------------------------------------
  // Books that do not cross
  // --------------------------------------------------------------------------
  task auction_no_cross();
    call_tables();
    begin_test(60, 8, 64, 0);
    traffic.gap_max_ns = 10;

    // Apart by one level, bids only, offers only, empty
    bid(1, 127, 40);
    bid(1, 120, 5);
    offer(1, 128, 40);
    bid(2, 250, 30);
    bid(2, 0, 30);
    offer(3, 0, 12);
    offer(3, 255, 12);
    for (int i = 1; i <= 4; i++) expect_level(i, -1, "no cross");
    for (int i = 1; i <= 4; i++) set_phase(i, PHASE_OPEN);

    // Continuous trading against the untouched book
    traffic.send(traffic.add(THIRD, 1, 1, traffic.base(1) + 120, 50, TIF_IOC), 2);
    traffic.send(traffic.add(THIRD, 2, 1, traffic.base(2) + 0, 70), 2);
    wait_sent();
    finish_check("auction_no_cross");
    expect_uncrossed(0, 4, "auction_no_cross");
    expect_true(env.book.fill_count >= 3, "continuous fills after the open");
  endtask

  // --------------------------------------------------------------------------
  // Ties of the price rule
  // --------------------------------------------------------------------------
  task auction_ties();
    call_tables();
    begin_test(60, 8, 64, 0);
    traffic.gap_max_ns = 10;

    // Volume 10 on levels 50 to 60, imbalance 5 below 60 and 2 at 60
    bid(5, 60, 7);
    bid(5, 60, 5, 0, THIRD);
    bid(5, 59, 3);
    offer(5, 50, 4);
    offer(5, 50, 6, 0, THIRD);
    expect_level(5, 60, "tied volume, imbalance decides");

    // Volume and imbalance tie from 40 to 60, below the reference (base + 128)
    bid(6, 60, 10);
    offer(6, 40, 10);
    expect_level(6, 60, "tied imbalance, reference above the range");

    // The same book with the reference moved inside the range by a control message
    bid(7, 60, 10);
    offer(7, 40, 10);
    set_reference(7, traffic.base(7) + 44);
    expect_level(7, 44, "tied imbalance, reference inside");

    // Reference centred in a three-level tie
    bid(8, 46, 10);
    offer(8, 44, 10);
    set_reference(8, traffic.base(8) + 45);
    expect_level(8, 45, "reference centred");

    // Reference far outside the band on both sides
    bid(9, 200, 10);
    offer(9, 20, 10);
    set_reference(9, traffic.base(9) - 100000);
    expect_level(9, 20, "reference below the band");
    bid(10, 200, 10);
    offer(10, 20, 10);
    set_reference(10, traffic.base(10) + 100000);
    expect_level(10, 200, "reference above the band");

    // Reference inside the band but outside the crossed range
    bid(11, 90, 10);
    bid(11, 80, 10);
    offer(11, 70, 15);
    set_reference(11, traffic.base(11) + 10);
    expect_level(11, 70, "reference below the crossed range");

    for (int i = 5; i <= 11; i++) set_phase(i, PHASE_OPEN);
    wait_sent();
    finish_check("auction_ties");
    expect_uncrossed(7, 0, "auction_ties");
    expect_not_crossed(5, 11);
  endtask

  // --------------------------------------------------------------------------
  // Crossing at the band edges, market orders resting in PREOPEN
  // --------------------------------------------------------------------------
  task auction_edges();
    call_tables();
    begin_test(60, 8, 64, 0);
    traffic.gap_max_ns = 10;

    bid(12, 0, 12);
    offer(12, 0, 5);
    offer(12, 1, 50);
    expect_level(12, 0, "cross at level 0");

    bid(13, 255, 5);
    bid(13, 254, 50);
    offer(13, 255, 12);
    expect_level(13, 255, "cross at level 255");

    // Market orders rest at the band edges and cross every level
    traffic.send(traffic.add(BUYER, 14, 0, 0, 30, TIF_REST, 1), 0);
    traffic.send(traffic.add(SELLER, 14, 1, 0, 20, TIF_REST, 1), 1);
    offer(14, 200, 15);
    set_reference(14, traffic.base(14) + 250);

    for (int i = 12; i <= 14; i++) set_phase(i, PHASE_OPEN);
    bid(12, 0, 4);
    offer(13, 255, 9);
    wait_sent();
    finish_check("auction_edges");
    expect_uncrossed(3, 0, "auction_edges");
    expect_not_crossed(12, 14);
  endtask

  // --------------------------------------------------------------------------
  // Icebergs whose hidden quantity decides the price
  // --------------------------------------------------------------------------
  task auction_iceberg();
    call_tables();
    begin_test(60, 8, 64, 0);
    traffic.gap_max_ns = 10;

    // Open totals give volume 83 from 135, visible totals alone 20 from 125 to 130
    bid(20, 140, 100, 5);
    bid(20, 140, 10, 0, THIRD);
    bid(20, 130, 30);
    offer(20, 125, 20);
    offer(20, 135, 60, 7);
    offer(20, 135, 3, 0, THIRD);
    expect_level(20, 135, "hidden quantity decides");

    // An offer iceberg refreshed behind a plain order on the last level traded
    bid(21, 150, 45);
    offer(21, 140, 40, 6);
    offer(21, 140, 2, 0, THIRD);
    offer(21, 141, 10);

    // Same firm on both sides with STP set: no self-trade prevention in the auction
    bid(22, 130, 10, 0, BUYER, STP_BOTH);
    offer(22, 130, 10, 0, BUYER + 5, STP_AGGRESSOR);

    for (int i = 20; i <= 22; i++) set_phase(i, PHASE_OPEN);
    offer(20, 140, 30);
    bid(21, 141, 20);
    wait_sent();
    finish_check("auction_iceberg");
    expect_uncrossed(3, 0, "auction_iceberg");
    expect_true(uncross_fills() >= 20, $sformatf("iceberg refreshes in the uncross (%0d fills)", uncross_fills()));
    expect_not_crossed(20, 22);
  endtask

  // --------------------------------------------------------------------------
  // Phase change exactly between two orders
  // --------------------------------------------------------------------------
  task auction_boundary();
    msg_t tied;
    int rank_control, rank_tied;
    call_tables();
    begin_test(200, 8, 64, 0);
    traffic.gap_max_ns = 1;

    bid(24, 130, 20);
    offer(24, 126, 10);
    bid(24, 129, 5);
    // Rejected with PHASE in PREOPEN
    traffic.send(traffic.add(THIRD, 24, 1, traffic.base(24) + 120, 5, TIF_IOC), 2);
    set_phase(24, PHASE_OPEN);

    // Same timestamp as the open on port 3: the rotating priority puts it
    // before or after the open
    tied = traffic.add(3 * 256 + 2, 24, 1, traffic.base(24) + 120, 2, TIF_IOC);
    tied.timestamp = 64'(traffic.clock_ns);
    traffic.send(tied, 3, -1, 1);
    rank_control = (0 - int'(tied.timestamp[3:0])) & 15;
    rank_tied = (3 - int'(tied.timestamp[3:0])) & 15;

    // One nanosecond later on another port: trades continuously
    traffic.send(traffic.add(THIRD, 24, 1, traffic.base(24) + 120, 5, TIF_IOC), 2);
    offer(24, 129, 8);
    traffic.send(traffic.add(THIRD + 1, 24, 1, traffic.base(24) + 128, 3, TIF_REST, 0, 1), 2);
    set_phase(24, PHASE_HALTED);
    offer(24, 100, 50);
    bid(24, 140, 10);
    set_phase(24, PHASE_OPEN);
    offer(24, 100, 1);
    wait_sent();
    finish_check("auction_boundary");
    expect_uncrossed(2, 0, "auction_boundary");
    expect_true(env.book.reject_count[R_PHASE] == 1 + (rank_tied < rank_control),
                $sformatf("IOCs before the open rejected, those after accepted (ranks %0d, %0d)", rank_control,
                          rank_tied));
    expect_not_crossed(24, 24);
  endtask

  // --------------------------------------------------------------------------
  // Reopening after HALTED, and PREOPEN or HALTED through CLOSED to OPEN
  // --------------------------------------------------------------------------
  task auction_reopen();
    logic [25:0] id;
    env.standard_tables(8, 64, PHASE_OPEN);
    begin_test(60, 8, 64, 0);
    traffic.gap_max_ns = 10;

    // Halted in continuous trading, crossed during the halt, reopened
    bid(30, 120, 20);
    offer(30, 122, 20);
    set_phase(30, PHASE_HALTED);
    bid(30, 125, 15);
    offer(30, 118, 30);
    set_phase(30, PHASE_OPEN);

    // PREOPEN crossed, then CLOSED with a cancel, then OPEN
    set_phase(31, PHASE_PREOPEN);
    bid(31, 140, 25);
    id = traffic.last_order_id();
    bid(31, 139, 10);
    offer(31, 110, 30);
    set_phase(31, PHASE_CLOSED);
    bid(31, 150, 10);
    traffic.send(traffic.cancel(BUYER, id), 0);
    set_phase(31, PHASE_OPEN);

    // HALTED crossed, then CLOSED, then OPEN
    set_phase(32, PHASE_HALTED);
    bid(32, 100, 9);
    offer(32, 99, 4);
    set_phase(32, PHASE_CLOSED);
    set_phase(32, PHASE_OPEN);

    // OPEN to OPEN runs no uncross
    set_phase(30, PHASE_OPEN);

    // Continuous orders after each reopen
    bid(30, 130, 5);
    offer(31, 100, 5);
    bid(32, 120, 5);
    wait_sent();
    finish_check("auction_reopen");
    expect_uncrossed(3, 0, "auction_reopen");
    expect_true(env.book.reject_count[R_PHASE] == 1, "add rejected while CLOSED");
    expect_not_crossed(30, 32);
  endtask

  // --------------------------------------------------------------------------
  // Uncross on a lane whose store is exhausted
  // --------------------------------------------------------------------------
  task auction_store_full();
    int slots = env.config_.lane_slots;
    call_tables();
    begin_test(60, 8, 64, 0);
    traffic.gap_max_ns = 2;

    // Half the store crossing on one instrument with near-full quantities,
    // so level totals pass 2^24, the rest resting elsewhere
    for (int i = 0; i < slots; i++) begin
      if (i < slots / 2) begin
        if (i % 2 == 0) bid(40, 100 + (i / 2) % 60, 65535 - i % 3, i % 16 == 0 ? 4000 : 0);
        else offer(40, 70 + (i / 2) % 60, 65535 - i % 7, 0, THIRD);
      end else begin
        bid(41 + i % 4, 10 + i % 50, 1);
      end
      if (i % 256 == 255) wait_sent();
    end
    bid(40, 150, 5);
    offer(40, 90, 5);
    set_phase(40, PHASE_OPEN);
    for (int i = 0; i < 40; i++) bid(41, 60, 1);
    wait_sent();
    finish_check("auction_store_full", 800);
    expect_true(env.book.reject_count[R_NO_FREE_SLOT] == 2, "store exhausted before the open");
    expect_uncrossed(1, 0, "auction_store_full");
    expect_true(uncross_fills() > 100, $sformatf("uncross of a full store (%0d fills)", uncross_fills()));
    expect_true(env.book.uncross_volume > 64'd1 << 24, $sformatf("uncross volume %0d past 2^24",
                                                                  env.book.uncross_volume));
  endtask

  // --------------------------------------------------------------------------
  // A lane outside the walk mask
  // --------------------------------------------------------------------------
  task auction_lane_disabled();
    int lanes = env.config_.num_lanes;
    int off = lanes > 2 ? 2 : lanes - 1;
    call_tables(16);
    env.config_.lane_enabled[off] = 0;
    begin_test(60, 8, 16, 0);
    traffic.gap_max_ns = 10;
    for (int i = 0; i < 8; i++) begin
      bid(i, 130, 10 + i);
      offer(i, 125, 8);
    end
    set_phase(off, PHASE_OPEN);
    set_phase(0, PHASE_OPEN, 1);
    for (int i = 0; i < 8; i++) offer(i, 100, 3);
    wait_sent();
    finish_check("auction_lane_disabled");
    expect_true(lanes > 1, "test built with several lanes");
    expect_true(env.book.reject_count[R_LANE_DISABLED] >= 4, "adds on the disabled lane rejected");
    expect_uncrossed(8 - 8 / lanes, 16 - 16 / lanes - (8 - 8 / lanes), "auction_lane_disabled");
  endtask

  // --------------------------------------------------------------------------
  // All-instruments opens in which some enabled lanes have nothing to uncross
  // --------------------------------------------------------------------------
  task auction_walk_gaps();
    call_tables(16, PHASE_OPEN);
    begin_test(60, 8, 16, 0);
    traffic.gap_max_ns = 10;

    // Lanes 0 and 1 have no instrument to open
    set_phase(2, PHASE_PREOPEN);
    set_phase(7, PHASE_HALTED);
    bid(2, 130, 10);
    offer(2, 126, 4);
    set_phase(0, PHASE_OPEN, 1);
    bid(1, 100, 5);

    // Lanes 1 and 3 have none
    set_phase(4, PHASE_HALTED);
    set_phase(6, PHASE_PREOPEN);
    bid(4, 120, 8);
    offer(4, 119, 8);
    set_phase(0, PHASE_OPEN, 1);
    offer(1, 100, 5);
    wait_sent();
    finish_check("auction_walk_gaps");
    expect_true(env.config_.num_lanes == 4, "test built with four lanes");
    expect_uncrossed(2, 2, "auction_walk_gaps");
  endtask

  // --------------------------------------------------------------------------
  // All-instruments open of random books, with output backpressure
  // --------------------------------------------------------------------------
  task auction_open_all();
    int instruments = env.config_.num_lanes * env.config_.lane_instruments;
    int orders = 6;
    void'($value$plusargs("ORDERS=%d", orders));
    for (int p = 0; p < PORTS; p++)
      for (int k = 0; k < 8; k++) env.config_.add_session(p * 256 + k, 1 + ((p * 256 + k) % 5), k == 0, k < 2);
    for (int i = 0; i < instruments; i++) begin
      int base = 600 * i - 300000;
      env.config_.add_instrument(i, i % env.config_.num_lanes, i / env.config_.num_lanes, base,
                                 base + 100 + traffic.random.below(56), PHASE_PREOPEN);
    end
    begin_test(100, 8, instruments, 0);
    env.report_monitor.ready_percent = 50;
    env.md_monitor.ready_percent = 40;
    traffic.gap_max_ns = 2;
    for (int i = 0; i < instruments; i++) begin
      for (int n = 0; n < orders; n++) begin
        bit side = traffic.random.chance(50);
        int level = side ? traffic.random.range(100, 140) : traffic.random.range(116, 156);
        int display = traffic.random.chance(15) ? traffic.random.range(1, 20) : 0;
        int quantity = traffic.random.range(display + 1, 60);
        int port = traffic.random.below(PORTS);
        traffic.send(traffic.add(port * 256 + 2 + traffic.random.below(5), i, side, traffic.base(i) + level, quantity,
                                 TIF_REST, 0, 0, STP_NONE, display), port);
      end
      if (i % 32 == 31) wait_sent();
    end
    set_phase(0, PHASE_OPEN, 1);
    for (int i = 0; i < 200; i++) traffic.random_message();
    wait_sent();
    finish_check("auction_open_all", 2000);
    expect_true(env.book.uncross_count == instruments,
                $sformatf("%0d uncrosses for %0d instruments", env.book.uncross_count, instruments));
    expect_true(auction_count(1) > instruments / 2, "most books crossed");
    expect_not_crossed(0, instruments - 1);
  endtask

  // --------------------------------------------------------------------------
  // Random continuous traffic with phase changes
  // --------------------------------------------------------------------------
  task auction_random();
    int messages = 2000;
    int ready = 80;
    void'($value$plusargs("MESSAGES=%d", messages));
    void'($value$plusargs("READY=%d", ready));
    begin_test(300);
    if (traffic.phase_percent == 0) traffic.phase_percent = 5;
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

    // A stream whose call phases drew little crossing interest runs on, up
    // to twice its length, until the shadow book has seen the floor of
    // uncrosses with volume. The floor below still counts the model's.
    for (int extra = 0; extra < messages && shadow_auction_count() < messages / 400; extra += 256) begin
      for (int i = 0; i < 256; i++) begin
        traffic.random_message();
        if (i % 64 == 63) traffic.heartbeats_all();
      end
      wait_sent();
    end
    finish_check("auction_random");
    $display("auction_random: %0d messages, %0d uncrosses, %0d with volume, %0d uncross fills, volume %0d",
             traffic.messages_sent, env.book.uncross_count, auction_count(1), uncross_fills(), env.book.uncross_volume);
    expect_true(auction_count(1) >= messages / 400, "uncrosses with volume present");
    expect_true(env.book.fill_count > messages / 50, "fills present");
  endtask

  // --------------------------------------------------------------------------
  // Replay of a stream with phase changes under other backpressure
  // --------------------------------------------------------------------------
  // The stream starts at a fixed time of day, because the time read after
  // configuration can differ by a nanosecond between runs
  task replay_run(int ready, int aw_ready, int b_delay, bit [63:0] timing_seed, longint start_tod,
                  ref logic [255:0] reports[$], ref logic [255:0] updates[$], ref logic [255:0] records[$]);
    env.sys.tod_offset = start_tod - ((env.sys.cycle + 1) * 5) / 3;
    env.reset_engine();
    env.report_monitor.ready_percent = ready;
    env.md_monitor.ready_percent = ready;
    env.dram.aw_ready_percent = aw_ready;
    env.dram.w_ready_percent = aw_ready;
    env.dram.b_delay_max = b_delay;
    env.configure();
    traffic.restart(start_tod + 20000, seed, timing_seed);
    traffic.skew_max_ns = 250;
    traffic.phase_percent = 5;
    for (int i = 0; i < 1500; i++) begin
      traffic.random_message();
      if (i % 64 == 63) traffic.heartbeats_all(traffic.timing.range(0, 200));
      if (i % 256 == 255) wait_sent();
    end
    traffic.heartbeats_all();
    wait_sent();
    finish_check("auction_replay run");
    reports = env.report_monitor.beats;
    updates = env.md_monitor.beats;
    env.journal.stream(records);
  endtask

  task auction_replay();
    logic [255:0] reports[2][$];
    logic [255:0] updates[2][$];
    logic [255:0] records[2][$];
    longint start_tod;
    env.config_.hold_window = 400;
    env.standard_tables();
    start_tod = now_ns() + 1000;
    replay_run(100, 100, 0, seed ^ 1, start_tod, reports[0], updates[0], records[0]);
    replay_run(55, 60, 40, seed ^ 2, start_tod, reports[1], updates[1], records[1]);
    expect_true(auction_count(1) > 0, "uncrosses with volume in the stream");
    expect_true(reports[0].size() > 0 && reports[0] == reports[1],
                $sformatf("report streams identical (%0d, %0d beats)", reports[0].size(), reports[1].size()));
    expect_true(updates[0].size() > 0 && updates[0] == updates[1],
                $sformatf("market-data streams identical (%0d, %0d beats)", updates[0].size(), updates[1].size()));
    expect_true(records[0].size() > 0 && records[0] == records[1],
                $sformatf("journal streams identical (%0d, %0d records)", records[0].size(), records[1].size()));
  endtask

  // --------------------------------------------------------------------------
  // Dispatch
  // --------------------------------------------------------------------------
  virtual task run(string name);
    case (name)
      "auction":               auction();
      "auction_no_cross":      auction_no_cross();
      "auction_ties":          auction_ties();
      "auction_edges":         auction_edges();
      "auction_iceberg":       auction_iceberg();
      "auction_boundary":      auction_boundary();
      "auction_reopen":        auction_reopen();
      "auction_store_full":    auction_store_full();
      "auction_lane_disabled": auction_lane_disabled();
      "auction_walk_gaps":     auction_walk_gaps();
      "auction_open_all":      auction_open_all();
      "auction_random":        auction_random();
      "auction_replay":        auction_replay();
      default:                 super.run(name);
    endcase
  endtask
endclass
