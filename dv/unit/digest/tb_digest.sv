// ============================================================================
// tb_digest.sv : digest unit against a bit-serial CRC-64 reference
// ============================================================================

module tb_digest;

  import hsm_pkg::*;

  localparam int MAX_CYCLES = 400000;
  localparam int STALL_LIMIT = 5000;
  localparam int CHANNELS = 2;
  localparam int BOUNDARY_DEPTH = 8;
  localparam int OWN_DEPTH = BOUNDARY_DEPTH + 2;
  localparam int RECEIVED_DEPTH = 4;

  // Sequence base just below a 32-bit carry, so the compares see both halves.
  // +SEQ_BASE sets another, such as one below the wrap from 2^64 - 1 to 0.
  logic [SEQ_W-1:0] seq_base = 64'h0000_0001_FFFF_FFF0;

  // Check value of CRC-64/ECMA-182 over the nine ASCII digits "123456789"
  localparam logic [CRC_W-1:0] CRC_CHECK = 64'h6C40_DF5F_0B49_7347;

  logic clk = 1'b0;
  logic rst_n = 1'b0;

  always #1 clk = !clk;

  // ==========================================================================
  // Design under test
  // ==========================================================================

  hsm_mirror_if engine ();
  hsm_mirror_digest_if link ();
  hsm_axis_if merger_report ();
  hsm_axis_if merger_md ();
  hsm_axis_if report ();
  hsm_axis_if md ();
  hsm_cfg_if cfg ();
  hsm_stat_if stat ();

  logic [2*SEQ_W-1:0] published_out;
  logic [2*SEQ_W-1:0] published_in;

  hsm_mirror_digest u_dut (
      .clk          (clk),
      .rst_n        (rst_n),
      .engine       (engine),
      .link         (link),
      .merger_report(merger_report),
      .merger_md    (merger_md),
      .report       (report),
      .md           (md),
      .published_out(published_out),
      .published_in (published_in),
      .cfg          (cfg),
      .stat         (stat)
  );

  // ==========================================================================
  // Reference CRC, one bit at a time
  // ==========================================================================

  function automatic logic [CRC_W-1:0] crc_bit(logic [CRC_W-1:0] crc, logic bit_in);
    logic feedback;
    feedback = crc[CRC_W-1] ^ bit_in;
    crc      = crc << 1;
    if (feedback) crc = crc ^ CRC64_POLY;
    return crc;
  endfunction

  function automatic logic [CRC_W-1:0] crc_beat(logic [CRC_W-1:0] crc, logic [BEAT_W-1:0] beat);
    for (int i = BEAT_W - 1; i >= 0; i--) crc = crc_bit(crc, beat[i]);
    return crc;
  endfunction

  function automatic logic [CRC_W-1:0] crc_text(string text);
    logic [CRC_W-1:0] crc;
    crc = '0;
    for (int i = 0; i < text.len(); i++) begin
      for (int b = 7; b >= 0; b--) crc = crc_bit(crc, text[i][b]);
    end
    return crc;
  endfunction

  // ==========================================================================
  // Model state
  // ==========================================================================

  typedef logic [BEAT_W-1:0] beat_t;

  beat_t                                offer                [CHANNELS] [$];
  beat_t                                port_expect          [CHANNELS] [$];
  int                                   pending_beats        [       $];
  logic        [             SEQ_W-1:0] next_seq;
  logic        [             SEQ_W-1:0] finish_next;
  logic        [             SEQ_W-1:0] channel_count        [CHANNELS];
  logic        [             SEQ_W-1:0] taken_count          [CHANNELS];
  logic        [             SEQ_W-1:0] peer_count           [CHANNELS];

  // Interval being built
  logic        [MIR_INTERVAL_NUM_W-1:0] interval_num;
  logic        [             SEQ_W-1:0] interval_first;
  logic        [             SEQ_W-1:0] interval_last;
  int                                   interval_records;
  logic        [             CRC_W-1:0] interval_crc         [CHANNELS];
  logic        [       MIR_BEATS_W-1:0] interval_beats       [CHANNELS];

  // Digests due from the unit and digests to send it
  mir_digest_t                          own_expect           [       $];
  mir_digest_t                          received_send        [       $];
  logic        [             SEQ_W-1:0] first_of             [       $];

  // Rates in percent and holds, set by the tests
  int                                   offer_rate = 90;
  int                                   port_rate = 90;
  int                                   own_rate = 90;
  int                                   received_rate = 50;
  int                                   finish_rate = 80;
  logic                                 hold_finish = 1'b0;
  int                                   corrupt_rpt = -1;
  int                                   corrupt_md = -1;
  logic                                 hold_received = 1'b0;

  // Counts since the last reset
  int                                   intervals_seen;
  int                                   compared_seen;
  int                                   dropped_seen;
  int                                   own_seen;
  int                                   port_valid_in_quiet;
  int                                   errors = 0;
  int                                   cycle = 0;
  int                                   last_progress = 0;

  task automatic fail(string text);
    errors++;
    $display("MISMATCH %s at cycle %0d", text, cycle);
  endtask

  // ==========================================================================
  // Merger side: channel beats and finished strobes
  // ==========================================================================

  logic  side_valid[CHANNELS];
  logic  side_ready[CHANNELS];
  beat_t side_data [CHANNELS];

  assign merger_report.tdata  = side_data[0];
  assign merger_report.tvalid = side_valid[0];
  assign merger_report.tlast  = 1'b1;
  assign side_ready[0]        = merger_report.tready;
  assign merger_md.tdata      = side_data[1];
  assign merger_md.tvalid     = side_valid[1];
  assign merger_md.tlast      = 1'b1;
  assign side_ready[1]        = merger_md.tready;

  for (genvar c = 0; c < CHANNELS; c++) begin : g_offer
    always @(posedge clk) begin
      if (!rst_n) begin
        side_valid[c] <= 1'b0;
      end else if (!side_valid[c] || side_ready[c]) begin
        if ((offer[c].size() != 0) && ($urandom_range(99) < offer_rate)) begin
          side_valid[c] <= 1'b1;
          side_data[c]  <= offer[c].pop_front();
        end else begin
          side_valid[c] <= 1'b0;
        end
      end
    end
  end

  // Beats leave the unit, then the message finishes in order. A strobe can
  // follow the last beat by one cycle, earlier than the merger gives it.
  always @(posedge clk) begin
    beat_t             beat;
    logic  [SEQ_W-1:0] seq;
    cycle++;
    if (!rst_n) begin
      engine.finished_valid <= 1'b0;
    end else begin
      for (int c = 0; c < CHANNELS; c++) begin
        if (side_valid[c] && side_ready[c]) begin
          beat = side_data[c];
          seq  = beat[2*SEQ_W-1:SEQ_W];
          if (beat[SEQ_W-1:0] != taken_count[c])
            fail($sformatf("channel %0d beat out of order", c));
          if (u_dut.quiet && (beat[SEQ_W-1:0] >= peer_count[c])) begin
            fail($sformatf(
                 "channel %0d beat %0d consumed above the peer count %0d",
                 c,
                 beat[SEQ_W-1:0],
                 peer_count[c]
                 ));
          end
          taken_count[c]++;
          if (seq - finish_next >= SEQ_W'(pending_beats.size())) begin
            fail("beat of a finished or unknown message");
          end else begin
            pending_beats[seq-finish_next]--;
          end
          last_progress = cycle;
        end
      end
      if (!hold_finish && (pending_beats.size() != 0) && (pending_beats[0] == 0) && ($urandom_range(
              99
          ) < finish_rate)) begin
        engine.finished_valid <= 1'b1;
        engine.finished_seq   <= finish_next;
        finish_next++;
        void'(pending_beats.pop_front());
      end else begin
        engine.finished_valid <= 1'b0;
      end
    end
  end

  // ==========================================================================
  // Ports and link
  // ==========================================================================

  always @(posedge clk) begin
    report.tready  <= $urandom_range(99) < port_rate;
    md.tready      <= $urandom_range(99) < port_rate;
    link.own_ready <= $urandom_range(99) < own_rate;
  end

  // A beat consumed under QUIET leaves the expected port stream too
  task automatic check_port(int c, logic valid, logic ready, beat_t beat, logic taken);
    if ((valid && ready) || taken) begin
      if (port_expect[c].size() == 0) begin
        fail($sformatf("channel %0d beat not due", c));
      end else if (port_expect[c].pop_front() !== (taken && !valid ? side_data[c] : beat)) begin
        fail($sformatf("channel %0d beat differs", c));
      end
    end
  endtask

  always @(posedge clk) begin
    mir_digest_t got;
    if (rst_n) begin
      if (u_dut.quiet && (report.tvalid || md.tvalid)) port_valid_in_quiet++;
      check_port(0, report.tvalid, report.tready, report.tdata, side_valid[0] && side_ready[0]);
      check_port(1, md.tvalid, md.tready, md.tdata, side_valid[1] && side_ready[1]);
      if (link.own_valid && link.own_ready) begin
        got = link.own;
        own_seen++;
        if (own_expect.size() == 0) begin
          fail("own digest not due");
        end else if (got !== own_expect[0]) begin
          fail($sformatf(
               "own digest of interval %0d: got %h, expected %h", got.interval, got, own_expect[0]
               ));
          void'(own_expect.pop_front());
        end else begin
          void'(own_expect.pop_front());
        end
      end
      if (stat.mir_interval) intervals_seen++;
      if (stat.mir_compared) compared_seen++;
      if (stat.mir_dropped) dropped_seen++;
    end
    if (cycle > MAX_CYCLES) $fatal(1, "watchdog: %0d cycles", cycle);
  end

  // Received digests, in interval order
  always @(posedge clk) begin
    if (!rst_n) begin
      link.received_valid <= 1'b0;
    end else if (!link.received_valid || link.received_ready) begin
      if (!hold_received && (received_send.size() != 0) && ($urandom_range(
              99
          ) < received_rate)) begin
        link.received_valid <= 1'b1;
        link.received       <= received_send.pop_front();
      end else begin
        link.received_valid <= 1'b0;
      end
    end
  end

  assign published_in = {peer_count[1], peer_count[0]};

  // ==========================================================================
  // Stimulus
  // ==========================================================================

  task automatic add_message(int report_beats, int md_beats);
    int counts[CHANNELS];
    beat_t beat;
    counts[0] = report_beats;
    counts[1] = md_beats;
    if (interval_records == 0) interval_first = next_seq;
    pending_beats.push_back(report_beats + md_beats);
    for (int c = 0; c < CHANNELS; c++) begin
      for (int k = 0; k < counts[c]; k++) begin
        beat = {$urandom, $urandom, $urandom, $urandom, next_seq, channel_count[c]};
        channel_count[c]++;
        offer[c].push_back(beat);
        port_expect[c].push_back(beat);
        interval_crc[c] = crc_beat(interval_crc[c], beat);
        interval_beats[c]++;
      end
    end
    interval_last = next_seq;
    interval_records++;
    next_seq++;
  endtask

  task automatic push_boundary(mir_boundary_t boundary);
    @(negedge clk);
    link.boundary_valid = 1'b1;
    link.boundary       = boundary;
    @(posedge clk);
    while (!link.boundary_ready) @(posedge clk);
    @(negedge clk);
    link.boundary_valid = 1'b0;
  endtask

  // Ends the interval. With after_finish the boundary waits until the
  // merger has finished the interval, the idle close that comes late.
  task automatic end_interval(logic after_finish, logic primary);
    mir_digest_t   digest;
    mir_boundary_t boundary;
    digest           = '0;
    digest.interval  = interval_num;
    digest.last_seq  = interval_last;
    digest.rpt_crc   = interval_crc[0];
    digest.md_crc    = interval_crc[1];
    digest.rpt_beats = interval_beats[0];
    digest.md_beats  = interval_beats[1];
    if (primary) begin
      own_expect.push_back(digest);
    end else begin
      if (int'(interval_num) == corrupt_rpt) digest.rpt_crc[17] ^= 1'b1;
      if (int'(interval_num) == corrupt_md) digest.md_beats += 1'b1;
      received_send.push_back(digest);
    end
    first_of.push_back(interval_first);
    boundary.interval = interval_num;
    boundary.last_seq = interval_last;
    if (after_finish) begin
      while (!seq_before(interval_last, finish_next)) @(negedge clk);
      repeat (3) @(negedge clk);
    end
    push_boundary(boundary);
    interval_num++;
    interval_records = 0;
    for (int c = 0; c < CHANNELS; c++) begin
      interval_crc[c]   = '0;
      interval_beats[c] = '0;
    end
  endtask

  task automatic run_intervals(int count, logic primary, int late_percent);
    for (int i = 0; i < count; i++) begin
      int records;
      records = 1 + $urandom_range(7);
      for (int r = 0; r < records; r++) begin
        add_message($urandom_range(3), ($urandom_range(3) == 0) ? 0 : $urandom_range(3));
        while ((offer[0].size() > 12) || (offer[1].size() > 12)) @(negedge clk);
      end
      end_interval($urandom_range(99) < late_percent, primary);
    end
  endtask

  task automatic random_rates();
    offer_rate    = 30 + $urandom_range(70);
    port_rate     = ($urandom_range(3) == 0) ? 10 : 50 + $urandom_range(50);
    own_rate      = ($urandom_range(3) == 0) ? 5 : 50 + $urandom_range(50);
    received_rate = 20 + $urandom_range(80);
    finish_rate   = 30 + $urandom_range(70);
  endtask

  task automatic wait_for(string what, int limit);
    int start;
    start = cycle;
    while (!((offer[0].size() == 0) && (offer[1].size() == 0) && !merger_report.tvalid &&
             !merger_md.tvalid && (pending_beats.size() == 0) && (own_expect.size() == 0) &&
             (received_send.size() == 0) && cfg.digest_idle)) begin
      @(negedge clk);
      if (cycle - start > limit) begin
        fail($sformatf(
             "%s did not drain: %0d own digests and %0d messages due",
             what,
             own_expect.size(),
             pending_beats.size()
             ));
        return;
      end
    end
    repeat (10) @(negedge clk);
  endtask

  // ==========================================================================
  // Reset and mode
  // ==========================================================================

  task automatic start(logic [1:0] mode, logic quiet);
    @(negedge clk);
    rst_n               = 1'b0;
    link.boundary_valid = 1'b0;
    cfg.mir_mode        = mode;
    cfg.mir_quiet       = quiet;
    cfg.mir_detach      = 1'b0;
    cfg.mir_failover    = 1'b0;
    for (int c = 0; c < CHANNELS; c++) begin
      offer[c].delete();
      port_expect[c].delete();
      channel_count[c]  = '0;
      taken_count[c]    = '0;
      peer_count[c]     = '0;
      interval_crc[c]   = '0;
      interval_beats[c] = '0;
    end
    pending_beats.delete();
    own_expect.delete();
    received_send.delete();
    first_of.delete();
    next_seq            = seq_base;
    finish_next         = seq_base;
    interval_num        = '0;
    interval_records    = 0;
    hold_finish         = 1'b0;
    hold_received       = 1'b0;
    intervals_seen      = 0;
    compared_seen       = 0;
    dropped_seen        = 0;
    own_seen            = 0;
    port_valid_in_quiet = 0;
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
  endtask

  task automatic set_mode(logic [1:0] mode, logic detach, logic failover);
    @(negedge clk);
    cfg.mir_mode     = mode;
    cfg.mir_quiet    = 1'b0;
    cfg.mir_detach   = detach;
    cfg.mir_failover = failover;
    @(negedge clk);
    cfg.mir_detach   = 1'b0;
    cfg.mir_failover = 1'b0;
  endtask

  task automatic expect_count(string name, int seen, int want);
    if (seen != want) fail($sformatf("%s: %0d, expected %0d", name, seen, want));
  endtask

  task automatic check_published();
    expect_count("published reports", int'(published_out[SEQ_W-1:0]), int'(taken_count[0]));
    expect_count("published updates", int'(published_out[2*SEQ_W-1:SEQ_W]), int'(taken_count[1]));
  endtask

  // ==========================================================================
  // Tests
  // ==========================================================================

  task automatic test_primary(int intervals);
    start(MIR_PRIMARY, 1'b0);
    for (int phase = 0; phase < 4; phase++) begin
      random_rates();
      run_intervals(intervals / 4, 1'b1, 15);
    end
    own_rate  = 100;
    port_rate = 100;
    wait_for("primary", 20000);
    expect_count("closed intervals", intervals_seen, int'(interval_num));
    expect_count("own digests", own_seen, int'(interval_num));
    check_published();
  endtask

  task automatic test_standby(int intervals, int bad_rpt, int bad_md);
    start(MIR_STANDBY, 1'b0);
    corrupt_rpt = bad_rpt;
    corrupt_md  = bad_md;
    for (int phase = 0; phase < 4; phase++) begin
      random_rates();
      run_intervals(intervals / 4, 1'b0, 15);
    end
    port_rate = 100;
    wait_for("standby", 20000);
    expect_count("closed intervals", intervals_seen, int'(interval_num));
    expect_count("compared intervals", compared_seen, int'(interval_num));
    if (!cfg.mir_compared_any) fail("COMPARED not set");
    expect_count("last compared", int'(cfg.mir_last_compared), int'(interval_num) - 1);
    if (bad_rpt < 0) begin
      if (cfg.mir_mismatch != '0) fail("mismatch without a difference");
    end else begin
      if (cfg.mir_mismatch != 2'b11) fail($sformatf("mismatch bits %b", cfg.mir_mismatch));
      expect_count("failing interval", int'(cfg.mir_fail_interval), bad_rpt);
      if (cfg.mir_fail_first != first_of[bad_rpt]) fail("failing interval first sequence number");
      if (cfg.mir_fail_last != (first_of[bad_rpt+1] - 1))
        fail("failing interval last sequence number");
    end
    check_published();
  endtask

  // The peer count rises in steps; nothing leaves on the ports, and each
  // channel consumes exactly up to the count
  logic generating;

  task automatic test_quiet(int intervals);
    logic [SEQ_W-1:0] want;
    logic [SEQ_W-1:0] held_at[CHANNELS];
    start(MIR_STANDBY, 1'b1);
    generating = 1'b1;
    fork
      begin
        run_intervals(intervals, 1'b0, 10);
        generating = 1'b0;
      end
      begin
        repeat (300) @(negedge clk);
        if ((taken_count[0] != 0) || (taken_count[1] != 0)) fail("consumed with a zero peer count");
        if (!cfg.mir_held) fail("HELD clear while beats wait");
        while (generating) begin
          for (int c = 0; c < CHANNELS; c++) peer_count[c] += $urandom_range(6);
          repeat (60) @(negedge clk);
          for (int c = 0; c < CHANNELS; c++) begin
            want = (peer_count[c] < channel_count[c]) ? peer_count[c] : channel_count[c];
            if (taken_count[c] != want) begin
              fail($sformatf(
                   "channel %0d consumed %0d beats with %0d allowed", c, taken_count[c], want));
            end
          end
        end
      end
    join
    for (int c = 0; c < CHANNELS; c++) peer_count[c] = channel_count[c];
    wait_for("QUIET", 20000);
    expect_count("compared intervals", compared_seen, int'(interval_num));
    expect_count("port beats under QUIET", port_valid_in_quiet, 0);
    check_published();

    // Failover with beats held: they leave on the ports in order
    $display("failover with beats held under QUIET");
    for (int c = 0; c < CHANNELS; c++) held_at[c] = peer_count[c];
    for (int i = 0; i < 2; i++) begin
      for (int r = 0; r < 3; r++) add_message(1, 1);
      end_interval(1'b0, 1'b0);
    end
    repeat (200) @(negedge clk);
    for (int c = 0; c < CHANNELS; c++) begin
      expect_count($sformatf("channel %0d beats past the peer count", c), int'(taken_count[c]),
                   int'(held_at[c]));
    end
    if (!cfg.mir_held) fail("HELD clear while beats wait");
    set_mode(MIR_PRIMARY, 1'b0, 1'b1);
    received_send.delete();
    port_rate = 100;
    wait_for("failover after QUIET", 20000);
    for (int c = 0; c < CHANNELS; c++) begin
      expect_count($sformatf("channel %0d beats after failover", c), int'(taken_count[c]),
                   int'(channel_count[c]));
      expect_count($sformatf("channel %0d beats due at the port", c), port_expect[c].size(), 0);
    end
    expect_count("port beats under QUIET", port_valid_in_quiet, 0);
    check_published();
  endtask

  task automatic test_full();
    int closed;
    $display("boundary queue full behind a held digest (PRIMARY)");
    start(MIR_PRIMARY, 1'b0);
    own_rate = 0;
    fork
      run_intervals(10, 1'b1, 0);
      begin
        while ((intervals_seen == 0) || link.boundary_ready) @(negedge clk);
        repeat (200) @(negedge clk);
        if (!link.own_valid) fail("boundary queue full without a held digest");
        if ((offer[0].size() != 0) || (offer[1].size() != 0)) fail("beats held behind the digest");
        expect_count("intervals closed behind the held digest", intervals_seen, 1);
        own_rate = 100;
      end
    join
    wait_for("full primary", 20000);
    expect_count("own digests", own_seen, 10);

    $display("received queue full (STANDBY)");
    start(MIR_STANDBY, 1'b0);
    hold_finish   = 1'b1;
    received_rate = 100;
    run_intervals(RECEIVED_DEPTH, 1'b0, 0);
    repeat (50) @(negedge clk);
    if (link.received_ready) fail("received queue not full");
    expect_count("received digests not taken", received_send.size(), 0);
    hold_finish = 1'b0;
    wait_for("full received", 20000);
    expect_count("compared intervals", compared_seen, RECEIVED_DEPTH);

    $display("own queue full, then boundary queue full (STANDBY)");
    start(MIR_STANDBY, 1'b0);
    hold_received = 1'b1;
    fork
      run_intervals(OWN_DEPTH + BOUNDARY_DEPTH + 2, 1'b0, 0);
      begin
        while ((intervals_seen < OWN_DEPTH) || link.boundary_ready) @(negedge clk);
        repeat (100) @(negedge clk);
        closed = intervals_seen;
        expect_count("own digests queued", closed, OWN_DEPTH);
        if (link.boundary_ready) fail("boundary queue not full behind the own queue");
        hold_received = 1'b0;
      end
    join
    wait_for("full own", 20000);
    expect_count("compared intervals", compared_seen, OWN_DEPTH + BOUNDARY_DEPTH + 2);
  endtask

  task automatic test_detach();
    int closed;
    start(MIR_PRIMARY, 1'b0);
    own_rate = 0;
    run_intervals(BOUNDARY_DEPTH + 1, 1'b1, 0);
    repeat (50) @(negedge clk);
    if (!link.own_valid) fail("no held digest before detach");
    closed = intervals_seen;
    set_mode(MIR_OFF, 1'b1, 1'b0);
    if (link.own_valid) fail("held digest kept after detach");
    if (!link.boundary_ready) fail("boundary queue kept after detach");
    own_expect.delete();
    own_rate = 100;
    run_offline(200);
    expect_count("intervals closed after detach", intervals_seen, closed);
    expect_count("own digests after detach", own_seen, 0);
  endtask

  // Traffic with the mirror off: the beats pass, nothing else moves
  task automatic run_offline(int messages);
    for (int i = 0; i < messages; i++) begin
      add_message($urandom_range(3), $urandom_range(2));
      while ((offer[0].size() > 12) || (offer[1].size() > 12)) @(negedge clk);
      if (u_dut.g_channel[0].u_channel.term_valid || u_dut.g_channel[1].u_channel.term_valid) begin
        fail("CRC active with the mirror off");
      end
    end
    wait_for("off", 20000);
    check_published();
  endtask

  task automatic test_off();
    start(MIR_OFF, 1'b0);
    random_rates();
    run_offline(400);
    expect_count("closed intervals", intervals_seen, 0);
    expect_count("compared intervals", compared_seen, 0);
    if (u_dut.g_channel[0].u_channel.crc != '0) fail("report CRC moved with the mirror off");
  endtask

  task automatic test_failover();
    int queued;
    $display("failover with own digests left without a partner");
    start(MIR_STANDBY, 1'b0);
    hold_received = 1'b1;
    run_intervals(5, 1'b0, 0);
    while ((offer[0].size() != 0) || (offer[1].size() != 0) || (pending_beats.size() != 0)) begin
      @(negedge clk);
    end
    // Two more intervals stay open behind held finished strobes
    hold_finish = 1'b1;
    run_intervals(2, 1'b0, 0);
    while ((offer[0].size() != 0) || (offer[1].size() != 0) || merger_report.tvalid ||
           merger_md.tvalid) begin
      @(negedge clk);
    end
    repeat (20) @(negedge clk);
    queued = intervals_seen - compared_seen;
    expect_count("own digests waiting", queued, 5);
    set_mode(MIR_PRIMARY, 1'b0, 1'b1);
    repeat (20) @(negedge clk);
    expect_count("dropped digests", dropped_seen, queued);
    if (cfg.digest_idle) fail("bounded intervals dropped before the merger finished them");
    received_send.delete();
    hold_finish = 1'b0;
    while (pending_beats.size() != 0) @(negedge clk);
    repeat (20) @(negedge clk);
    if (!cfg.digest_idle) fail("intervals bounded before the failover still open");
    expect_count("own digests of intervals bounded before the failover", own_seen, 0);

    // The new primary digests only what follows
    random_rates();
    run_intervals(12, 1'b1, 10);
    own_rate = 100;
    wait_for("after failover", 20000);
    expect_count("own digests after failover", own_seen, 12);
    expect_count("compared after failover", compared_seen, 0);
    expect_count("intervals closed", intervals_seen, dropped_seen + own_seen);

    $display("failover with received digests and boundaries queued");
    start(MIR_STANDBY, 1'b0);
    hold_finish   = 1'b1;
    received_rate = 100;
    run_intervals(3, 1'b0, 0);
    repeat (50) @(negedge clk);
    if (link.boundary_ready && cfg.digest_idle) fail("nothing queued before failover");
    set_mode(MIR_OFF, 1'b0, 1'b1);
    repeat (20) @(negedge clk);
    if (!cfg.digest_idle) fail("boundary queue kept after failover");
    if (!link.received_ready) fail("received queue kept after failover");
    expect_count("compared", compared_seen, 0);
    expect_count("dropped", dropped_seen, 0);
  endtask

  // A new primary's first interval starts after the last boundary it took
  // as a standby. Records released since then had their beats taken before
  // the failover, or some of them after it.
  task automatic test_failover_replay(int rounds);
    int replayed;
    for (int round = 0; round < rounds; round++) begin
      start(MIR_STANDBY, 1'b0);
      random_rates();
      port_rate = 50 + $urandom_range(50);
      run_intervals(1 + $urandom_range(3), 1'b0, 0);
      replayed = $urandom_range(4);
      for (int r = 0; r < replayed; r++) add_message(1 + $urandom_range(2), $urandom_range(2));
      if ($urandom_range(1) == 0) begin
        wait_for("standby before failover", 20000);
      end else begin
        repeat ($urandom_range(12)) @(negedge clk);
      end
      set_mode(MIR_PRIMARY, 1'b0, 1'b1);
      received_send.delete();
      run_intervals(3, 1'b1, 20);
      own_rate  = 100;
      port_rate = 100;
      wait_for("primary after failover", 20000);
      expect_count("own digests after failover", own_seen, 3);
      expect_count("intervals closed", intervals_seen, compared_seen + dropped_seen + own_seen);
    end
  endtask

  // Failover under QUIET while the last beats of a bounded interval are
  // held and its digest never came. They leave after the failover, and no
  // digest of the new primary counts them.
  task automatic test_failover_held(int rounds);
    int held[CHANNELS];
    int records;
    for (int round = 0; round < rounds; round++) begin
      start(MIR_STANDBY, 1'b1);
      for (int c = 0; c < CHANNELS; c++) peer_count[c] = '1 >> 1;
      run_intervals(1 + $urandom_range(2), 1'b0, 0);
      wait_for("QUIET standby", 20000);
      records = 2 + $urandom_range(3);
      for (int c = 0; c < CHANNELS; c++) begin
        held[c]       = 1 + $urandom_range(2);
        peer_count[c] = channel_count[c] + SEQ_W'(2 * records - held[c]);
      end
      // The lower count reaches the gate through its registers first
      repeat (5) @(negedge clk);
      for (int r = 0; r < records; r++) add_message(2, 2);
      hold_received = 1'b1;
      end_interval(1'b0, 1'b0);
      repeat (200) @(negedge clk);
      for (int c = 0; c < CHANNELS; c++) begin
        expect_count($sformatf("channel %0d beats held", c), int'(channel_count[c] - taken_count[c]),
                     held[c]);
      end
      if (!cfg.mir_held) fail("HELD clear while beats wait");
      set_mode(MIR_PRIMARY, 1'b0, 1'b1);
      received_send.delete();
      hold_received = 1'b0;
      random_rates();
      run_intervals(3, 1'b1, 20);
      own_rate  = 100;
      port_rate = 100;
      wait_for("primary after failover under QUIET", 20000);
      expect_count("own digests after failover", own_seen, 3);
      expect_count("intervals closed", intervals_seen, compared_seen + dropped_seen + own_seen);
      check_published();
    end
  endtask

  // ==========================================================================
  // Main
  // ==========================================================================

  always @(posedge clk) begin
    if (rst_n && (cycle - last_progress > STALL_LIMIT) &&
        ((offer[0].size() != 0) || (offer[1].size() != 0)) && !hold_finish && !u_dut.quiet) begin
      $fatal(1, "watchdog: no beat taken for %0d cycles", STALL_LIMIT);
    end
  end

  initial begin
    string test_name;
    int    intervals;

    if (!$value$plusargs("TEST=%s", test_name)) test_name = "primary";
    if (!$value$plusargs("INTERVALS=%d", intervals)) intervals = 80;
    void'($value$plusargs("SEQ_BASE=%h", seq_base));

    if (crc_text("123456789") != CRC_CHECK) begin
      fail($sformatf("reference CRC %h differs from the check value", crc_text("123456789")));
    end

    link.boundary_valid = 1'b0;
    link.boundary       = '0;
    cfg.mir_mode        = MIR_OFF;
    cfg.mir_quiet       = 1'b0;
    cfg.mir_detach      = 1'b0;
    cfg.mir_failover    = 1'b0;

    case (test_name)
      "primary":  test_primary(intervals);
      "standby":  test_standby(intervals, -1, -1);
      "mismatch": test_standby(intervals, 3, 7);
      "quiet":    test_quiet(intervals);
      "full":     test_full();
      "detach":   test_detach();
      "failover": test_failover();
      "failover_replay": test_failover_replay(intervals / 4);
      "failover_held": test_failover_held(intervals / 4);
      "off":      test_off();
      default:    $fatal(1, "unknown test %s", test_name);
    endcase

    $display("%0d intervals closed, %0d compared, %0d own digests, %0d dropped, %0d cycles",
             intervals_seen, compared_seen, own_seen, dropped_seen, cycle);
    if (errors == 0) begin
      $display("TEST PASSED");
    end else begin
      $display("TEST FAILED with %0d mismatches", errors);
      $error("digest test failed");
    end
    $finish;
  end

endmodule
