// ============================================================================
// tb_merger.sv : output merger against a reference of the drain rule
// ============================================================================

module tb_merger;

  import hsm_pkg::*;
  import tb_merger_pkg::*;
  localparam int MAX_CYCLES = 400000;
  localparam int STALL_LIMIT = 20000;

  logic clk = 1'b0;
  logic rst_n = 1'b0;

  always #1 clk = !clk;

  // ==========================================================================
  // Design under test
  // ==========================================================================

  hsm_order_if order_if ();
  hsm_event_if direct_if ();
  hsm_event_if lane_if[NUM_LANES] ();
  hsm_axis_if report_if ();
  hsm_axis_if md_if ();
  hsm_cfg_if cfg_if ();
  hsm_stat_if stat_if ();

  // Record-taken gate, open unless the test closes it
  hsm_mirror_if mirror_if ();
  logic             gate_on = 1'b0;
  logic [SEQ_W-1:0] taken_seq = '0;
  assign mirror_if.gate      = gate_on;
  assign mirror_if.taken_seq = taken_seq;

  hsm_out_merger #(
      .NUM_LANES(NUM_LANES)
  ) u_dut (
      .clk   (clk),
      .rst_n (rst_n),
      .order (order_if),
      .direct(direct_if),
      .lanes (lane_if),
      .report(report_if),
      .md    (md_if),
      .mirror(mirror_if),
      .cfg   (cfg_if),
      .stat  (stat_if)
  );

  // SEQ_BASE load, pulsed by the test while the merger is drained
  logic             seq_base_load = 1'b0;
  logic [SEQ_W-1:0] seq_base = '0;

  assign cfg_if.run = 1'b1;
  assign cfg_if.seq_base_load = seq_base_load;

  // ==========================================================================
  // Reference, generator and test settings
  // ==========================================================================

  merger_reference             reference = new();
  merger_stimulus              stimulus = new(reference);

  // Rates in percent, changed by the test phases
  int                          order_rate = 80;
  int                          source_rate               [NUM_SOURCES];
  int                          report_ready_rate = 100;
  int                          md_ready_rate = 100;
  logic                        source_hold               [NUM_SOURCES];
  logic                        order_hold = 1'b0;
  logic                        drop = 1'b0;

  // Records not yet taken, and finished strobes due, in sequence order
  logic            [SEQ_W-1:0] records                   [          $];
  logic            [SEQ_W-1:0] finish_due                [          $];
  int                          taken_rate = 50;
  logic                        records_hold = 1'b0;
  int                          finished_seen;

  // Sequence number steps seen on the order input
  logic            [SEQ_W-1:0] last_order_seq;
  logic                        order_seen = 1'b0;
  int                          wraps_seen = 0;
  int                          lower_loads = 0;

  // Counts since the last reset release
  int                          reports_seen;
  int                          updates_seen;
  int                          rejects_seen;
  int                          fills_seen;
  int                          implied_reports_seen;
  int                          implied_trades_seen;
  int                          tops_seen;
  int                          md_first_cycle;
  int                          md_last_cycle;
  int                          stat_reports;
  int                          stat_updates;
  int                          stat_rejects;
  int                          stat_fills;
  int                          reject_reason_errors;
  int                          errors = 0;

  // ==========================================================================
  // Drivers
  // ==========================================================================

  always @(posedge clk) begin
    if (drop) begin
      order_if.valid <= 1'b0;
    end else if (!order_if.valid || order_if.ready) begin
      if (!order_hold && (stimulus.order_queue.size() != 0) && ($urandom_range(
              99
          ) < order_rate)) begin
        order_if.valid <= 1'b1;
        order_if.entry <= stimulus.order_queue.pop_front();
      end else begin
        order_if.valid <= 1'b0;
      end
    end
  end

  always @(posedge clk) begin
    if (drop) begin
      direct_if.valid <= 1'b0;
    end else if (!direct_if.valid || direct_if.ready) begin
      if (!source_hold[0] && (stimulus.source_queue[0].size() != 0) && ($urandom_range(
              99
          ) < source_rate[0])) begin
        direct_if.valid <= 1'b1;
        direct_if.evt   <= stimulus.source_queue[0].pop_front();
      end else begin
        direct_if.valid <= 1'b0;
      end
    end
  end

  for (genvar l = 0; l < NUM_LANES; l++) begin : g_lane_driver
    always @(posedge clk) begin
      if (drop) begin
        lane_if[l].valid <= 1'b0;
      end else if (!lane_if[l].valid || lane_if[l].ready) begin
        if (!source_hold[l+1] && (stimulus.source_queue[l+1].size() != 0) && ($urandom_range(
                99
            ) < source_rate[l+1])) begin
          lane_if[l].valid <= 1'b1;
          lane_if[l].evt   <= stimulus.source_queue[l+1].pop_front();
        end else begin
          lane_if[l].valid <= 1'b0;
        end
      end
    end
  end

  logic lane_valid[NUM_LANES];
  logic lane_ready[NUM_LANES];

  for (genvar l = 0; l < NUM_LANES; l++) begin : g_lane_view
    assign lane_valid[l] = lane_if[l].valid;
    assign lane_ready[l] = lane_if[l].ready;
  end

  always @(posedge clk) begin
    report_if.tready <= $urandom_range(99) < report_ready_rate;
    md_if.tready     <= $urandom_range(99) < md_ready_rate;
  end

  // ==========================================================================
  // Monitors
  // ==========================================================================

  int cycle = 0;
  int last_progress = 0;
  logic lane_backed_up[NUM_LANES];

  always @(posedge clk) begin
    exec_report_t report_beat;
    md_update_t   md_beat;
    cycle++;

    if (!rst_n) begin
      if (report_if.tvalid || md_if.tvalid || order_if.ready || direct_if.ready) begin
        errors++;
        $display("MISMATCH valid or ready high during reset at cycle %0d", cycle);
      end
      for (int l = 0; l < NUM_LANES; l++) begin
        if (lane_ready[l]) begin
          errors++;
          $display("MISMATCH lane %0d ready during reset at cycle %0d", l, cycle);
        end
      end
    end else begin
      if (report_if.tvalid && report_if.tready) begin
        report_beat = report_if.tdata;
        if (reference.check_report(report_beat, cycle)) fills_seen++;
        if ((report_beat.rpt_type == RPT_FILL) && report_beat.tail.fill.implied) begin
          implied_reports_seen++;
        end
        if (report_if.tlast !== 1'b1) begin
          errors++;
          $display("MISMATCH report TLAST low at cycle %0d", cycle);
        end
        reports_seen++;
        if (report_beat.rpt_type == RPT_REJECT) rejects_seen++;
        last_progress = cycle;
      end
      if (md_if.tvalid && md_if.tready) begin
        md_beat = md_if.tdata;
        reference.check_update(md_if.tdata, cycle);
        if ((md_beat.md_type == MD_TRADE) && md_beat.implied) implied_trades_seen++;
        if (md_beat.md_type == MD_IMPLIED) tops_seen++;
        if (updates_seen == 0) md_first_cycle = cycle;
        md_last_cycle = cycle;
        if (md_if.tlast !== 1'b1) begin
          errors++;
          $display("MISMATCH market-data TLAST low at cycle %0d", cycle);
        end
        updates_seen++;
        last_progress = cycle;
      end
      if (stat_if.report) stat_reports++;
      if (stat_if.md_update) stat_updates++;
      if (stat_if.fill) stat_fills++;
      if (stat_if.reject) stat_rejects++;
      for (int l = 0; l < NUM_LANES; l++) begin
        if (lane_valid[l] && !lane_ready[l]) lane_backed_up[l] = 1'b1;
      end
    end

    if (cycle > MAX_CYCLES) begin
      $fatal(1, "watchdog: %0d cycles", cycle);
    end
    if ((cycle - last_progress > STALL_LIMIT) &&
        ((reference.reports.size() != 0) || (reference.updates.size() != 0))) begin
      $fatal(1, "watchdog: no output for %0d cycles with %0d reports and %0d updates due",
             STALL_LIMIT, reference.reports.size(), reference.updates.size());
    end
  end

  // Sequence order across the wrap from 2^64 - 1 to 0
  function automatic logic comes_before(logic [SEQ_W-1:0] first, logic [SEQ_W-1:0] second);
    return signed'(first - second) < 0;
  endfunction

  // Mirror out takes records in order at a random rate. Its count starts
  // at the first number of the segment and follows a SEQ_BASE load, as
  // the mirror's does. A beat may leave only once its record was taken,
  // and a message finishes in order once none of its beats is still due.
  always @(posedge clk) begin
    exec_report_t report_beat;
    md_update_t   md_beat;
    if (!rst_n) begin
      taken_seq <= stimulus.base_seq;
      records.delete();
      finish_due.delete();
    end else begin
      if (order_if.valid && order_if.ready) begin
        records.push_back(order_if.entry.seq);
        finish_due.push_back(order_if.entry.seq);
      end
      if (seq_base_load) begin
        taken_seq <= seq_base;
      end else if (!records_hold && (records.size() != 0) && ($urandom_range(99) < taken_rate)) begin
        taken_seq <= records.pop_front() + 1'b1;
      end
      report_beat = report_if.tdata;
      md_beat     = md_if.tdata;
      if (gate_on && report_if.tvalid && report_if.tready &&
          !comes_before(report_beat.global_seq, taken_seq)) begin
        errors++;
        $display("MISMATCH report of %0d sent before its record was taken", report_beat.global_seq);
      end
      if (gate_on && md_if.tvalid && md_if.tready && !comes_before(md_beat.global_seq, taken_seq)) begin
        errors++;
        $display("MISMATCH update of %0d sent before its record was taken", md_beat.global_seq);
      end
      if (mirror_if.finished_valid) begin
        finished_seen++;
        if ((finish_due.size() == 0) || (finish_due[0] != mirror_if.finished_seq)) begin
          errors++;
          $display("MISMATCH finished %0d out of order at cycle %0d", mirror_if.finished_seq,
                   cycle);
        end else begin
          void'(finish_due.pop_front());
        end
        if (((reference.reports.size() != 0) &&
             !comes_before(mirror_if.finished_seq, reference.reports[0].global_seq)) ||
            ((reference.updates.size() != 0) &&
             !comes_before(mirror_if.finished_seq, reference.updates[0].global_seq))) begin
          errors++;
          $display("MISMATCH finished %0d with a beat still due", mirror_if.finished_seq);
        end
      end
    end
  end

  // A wrap is an entry numbered after the one before it but below it
  always @(posedge clk) begin
    if (rst_n && order_if.valid && order_if.ready) begin
      if (order_seen && (order_if.entry.seq < last_order_seq) &&
          comes_before(last_order_seq, order_if.entry.seq)) begin
        wraps_seen++;
      end
      last_order_seq <= order_if.entry.seq;
      order_seen     <= 1'b1;
    end
  end

  // The reject reason strobe must carry the reason of the reject just sent
  logic [REASON_W-1:0] last_reject_reason;
  always @(posedge clk) begin
    exec_report_t beat;
    beat = report_if.tdata;
    if (rst_n && stat_if.reject && (stat_if.reject_reason !== last_reject_reason)) begin
      reject_reason_errors++;
    end
    if (rst_n && report_if.tvalid && report_if.tready && (beat.rpt_type == RPT_REJECT)) begin
      last_reject_reason <= beat.reason;
    end
  end

  // ==========================================================================
  // Test steps
  // ==========================================================================

  task automatic clear_counts();
    reports_seen         = 0;
    updates_seen         = 0;
    rejects_seen         = 0;
    fills_seen           = 0;
    implied_reports_seen = 0;
    implied_trades_seen  = 0;
    tops_seen            = 0;
    stat_reports         = 0;
    stat_updates         = 0;
    stat_rejects         = 0;
    stat_fills           = 0;
    reject_reason_errors = 0;
    finished_seen        = 0;
  endtask

  task automatic set_all_rates(int rate);
    for (int s = 0; s < NUM_SOURCES; s++) source_rate[s] = rate;
    order_rate = rate;
  endtask

  task automatic random_rates();
    for (int s = 0; s < NUM_SOURCES; s++) source_rate[s] = 10 + $urandom_range(90);
    order_rate = 10 + $urandom_range(90);
    case ($urandom_range(
        3
    ))
      0: begin
        report_ready_rate = 100;
        md_ready_rate     = 100;
      end
      1: begin
        report_ready_rate = 20 + $urandom_range(80);
        md_ready_rate     = 20 + $urandom_range(80);
      end
      2: begin
        report_ready_rate = 5;
        md_ready_rate     = 100;
      end
      default: begin
        report_ready_rate = 100;
        md_ready_rate     = 5;
      end
    endcase
  endtask

  // Resets in mid-traffic and offers a message in the first cycle after
  task automatic reset_engine(int cycles);
    @(negedge clk);
    drop  = 1'b1;
    rst_n = 1'b0;
    stimulus.clear();
    reference.clear();
    repeat (cycles) @(negedge clk);
    set_all_rates(100);
    stimulus.add_message(1'b1, 4'b0001, 3, -1, 0);
    drop = 1'b0;
    @(negedge clk);
    rst_n = 1'b1;
    clear_counts();

    // Sampled before the drivers move at this edge
    @(posedge clk);
    if (!(order_if.valid && order_if.ready && direct_if.valid && direct_if.ready &&
          lane_valid[0] && lane_ready[0])) begin
      errors++;
      $display("MISMATCH no transfer in the first cycle after reset");
    end
  endtask

  task automatic wait_drained();
    while ((reference.reports.size() != 0) || (reference.updates.size() != 0) ||
           (stimulus.order_queue.size() != 0)) begin
      @(negedge clk);
    end
    repeat (10) @(negedge clk);
  endtask

  task automatic run_random(int count, int max_events);
    for (int i = 0; i < count; i++) begin
      if ((i % 200) == 0) begin
        random_rates();
        taken_rate = 5 + $urandom_range(95);
      end
      if (gate_on && ((i % 500) == 250)) hold_records();
      stimulus.add_random_message(max_events);
      while (stimulus.order_queue.size() > 64) @(negedge clk);
    end
  endtask

  // Lane 1 fills its FIFO and stalls while the merger still waits for the
  // end mark of lane 0, the pattern the message model showed to deadlock
  // when a router feeds lanes piecewise.
  task automatic directed_walk();
    $display("directed: lane 1 backed up behind the end mark of lane 0");
    for (int l = 0; l < NUM_LANES; l++) lane_backed_up[l] = 1'b0;
    set_all_rates(100);
    source_hold[0] = 1'b1;
    source_hold[1] = 1'b1;
    stimulus.add_message(1'b1, 4'b0011, 3, 2, 60);
    repeat (200) @(negedge clk);
    source_hold[0] = 1'b0;
    repeat (20) @(negedge clk);
    source_hold[1] = 1'b0;
    wait_drained();
    if (!lane_backed_up[1]) begin
      errors++;
      $display("MISMATCH lane 1 never backed up in the directed walk");
    end
  endtask

  // Lane 0 holds a later message while the entry before it skips lane 0
  task automatic directed_skip();
    $display("directed: disabled lane skipped while it holds a later message");
    set_all_rates(100);
    for (int s = 0; s < NUM_SOURCES; s++) source_hold[s] = 1'b1;
    source_hold[1] = 1'b0;
    stimulus.add_message(1'b0, 4'b1010, 4, -1, 0);
    stimulus.add_message(1'b0, 4'b0001, 4, -1, 0);
    stimulus.add_message(1'b1, 4'b0101, 4, -1, 0);
    repeat (50) @(negedge clk);
    for (int s = 0; s < NUM_SOURCES; s++) source_hold[s] = 1'b0;
    wait_drained();
  endtask

  // Order entries arrive after their events, and the reverse
  task automatic directed_late_entry();
    $display("directed: order entries held back behind their events");
    set_all_rates(100);
    order_hold = 1'b1;
    for (int i = 0; i < 8; i++) stimulus.add_random_message(3);
    repeat (100) @(negedge clk);
    order_hold = 1'b0;
    wait_drained();
    for (int s = 0; s < NUM_SOURCES; s++) source_hold[s] = 1'b1;
    for (int i = 0; i < 8; i++) stimulus.add_random_message(3);
    repeat (100) @(negedge clk);
    for (int s = 0; s < NUM_SOURCES; s++) source_hold[s] = 1'b0;
    wait_drained();
  endtask

  // Cycles from an accepted event, or from the accepted order entry when it
  // comes last, to the cycle in which TVALID is first seen
  localparam int EVENT_LATENCY = 3;
  localparam int ENTRY_LATENCY = 6;

  task automatic measure_latency(logic entry_last);
    order_entry_t entry;
    event_t evt;
    int edges;

    set_all_rates(100);
    report_ready_rate = 100;
    md_ready_rate     = 100;
    wait_drained();
    entry       = '0;
    entry.seq   = stimulus.next_seq;
    entry.lanes = 4'b0001;
    evt         = stimulus.random_event(EVT_ACK, 1'b1);
    stimulus.next_seq++;
    reference.expect_event(evt, entry.seq, 1'b0);

    if (entry_last) begin
      stimulus.source_queue[1].push_back(evt);
      repeat (20) @(negedge clk);
      stimulus.order_queue.push_back(entry);
      do @(posedge clk); while (!(order_if.valid && order_if.ready));
    end else begin
      stimulus.order_queue.push_back(entry);
      repeat (20) @(negedge clk);
      stimulus.source_queue[1].push_back(evt);
      do @(posedge clk); while (!(lane_valid[0] && lane_ready[0]));
    end

    edges = 0;
    do begin
      @(posedge clk);
      edges++;
    end while (!report_if.tvalid && (edges < 50));

    if (edges != (entry_last ? ENTRY_LATENCY : EVENT_LATENCY)) begin
      errors++;
      $display("MISMATCH latency %0d cycles from the %s", edges, entry_last ? "entry" : "event");
    end else begin
      $display("latency %0d cycles from the %s", edges, entry_last ? "entry" : "event");
    end
    wait_drained();
  endtask

  // ==========================================================================
  // Implied fills and tops
  // ==========================================================================

  // The events of one implied fill as a lane gives them: the aggressor, its
  // two sources, their two levels, then the implied tops of the message
  task automatic push_implied_message(int lane, logic two_tops);
    order_entry_t entry;
    event_t events[$];
    event_t evt;
    implied_pair_t pair;

    entry       = '0;
    entry.seq   = stimulus.next_seq;
    entry.lanes = NUM_LANES'(1 << lane);
    stimulus.next_seq++;
    stimulus.order_queue.push_back(entry);

    for (int k = 0; k < 3; k++) begin
      evt           = stimulus.random_event(EVT_IMPLIED, 1'b0);
      evt.aggressor = k == 0;
      events.push_back(evt);
    end
    events.push_back(stimulus.random_event(EVT_LEVEL, 1'b0));
    events.push_back(stimulus.random_event(EVT_LEVEL, 1'b0));
    pair = implied_pair_t'({$urandom, $urandom, $urandom, $urandom});
    pair.two = two_tops;
    if (!two_tops) pair.second = '0;
    events.push_back(implied_top_event(pair, 1'b1));

    foreach (events[i]) begin
      stimulus.source_queue[lane+1].push_back(events[i]);
      reference.expect_event(events[i], entry.seq, entry.late);
    end
  endtask

  task automatic expect_beats(string name, int seen, int want);
    if (seen != want) begin
      errors++;
      $display("MISMATCH %s: %0d beats, expected %0d", name, seen, want);
    end
  endtask

  // Two implied fills under each kind of backpressure. Each gives three
  // implied fill reports, three implied trades and one top update.
  task automatic directed_implied_fill();
    int rates[3][2] = '{'{100, 100}, '{5, 100}, '{100, 5}};
    $display("directed: implied fills under backpressure");
    set_all_rates(100);
    foreach (rates[i]) begin
      report_ready_rate = rates[i][0];
      md_ready_rate     = rates[i][1];
      wait_drained();
      clear_counts();
      push_implied_message(i, 1'b1);
      push_implied_message(i, 1'b0);
      wait_drained();
      expect_beats("implied fill reports", implied_reports_seen, 6);
      expect_beats("implied trades", implied_trades_seen, 6);
      expect_beats("implied top updates", tops_seen, 2);
      expect_beats("reports", reports_seen, 6);
      expect_beats("updates", updates_seen, 12);
      check_counts();
      expect_beats("fill strobes", stat_fills, 2);
    end
  endtask

  // Messages of one implied fill each on lanes 0 and 1 in turn. The
  // market-data channel has six beats a message and must send one every
  // cycle.
  localparam int IMPLIED_MESSAGES = 100;
  localparam int STREAM_SLACK = 8;

  task automatic directed_implied_stream();
    int span;
    $display("directed: %0d implied fills back to back", IMPLIED_MESSAGES);
    set_all_rates(100);
    report_ready_rate = 100;
    md_ready_rate     = 100;
    wait_drained();
    clear_counts();
    for (int i = 0; i < IMPLIED_MESSAGES; i++) push_implied_message(i % 2, i % 3 == 0);
    wait_drained();
    span = md_last_cycle - md_first_cycle + 1;
    $display("%0d market-data beats in %0d cycles", updates_seen, span);
    expect_beats("updates", updates_seen, 6 * IMPLIED_MESSAGES);
    if (span > updates_seen + STREAM_SLACK) begin
      errors++;
      $display("MISMATCH market-data channel idle for %0d cycles", span - updates_seen);
    end
    check_counts();
    expect_beats("fill strobes", stat_fills, IMPLIED_MESSAGES);
  endtask

  task automatic check_counts();
    if (stat_reports != reports_seen) begin
      errors++;
      $display("MISMATCH report strobes %0d, beats %0d", stat_reports, reports_seen);
    end
    if (stat_updates != updates_seen) begin
      errors++;
      $display("MISMATCH update strobes %0d, beats %0d", stat_updates, updates_seen);
    end
    if (stat_rejects != rejects_seen) begin
      errors++;
      $display("MISMATCH reject strobes %0d, rejects %0d", stat_rejects, rejects_seen);
    end
    if (stat_fills != fills_seen) begin
      errors++;
      $display("MISMATCH fill strobes %0d, fills %0d", stat_fills, fills_seen);
    end
    if (reject_reason_errors != 0) begin
      errors++;
      $display("MISMATCH %0d reject strobes with the wrong reason", reject_reason_errors);
    end
    if (!cfg_if.merger_idle) begin
      errors++;
      $display("MISMATCH merger not idle after draining");
    end
    if (finish_due.size() != 0) begin
      errors++;
      $display("MISMATCH %0d finished strobes missing", finish_due.size());
    end
  endtask

  // Records held back for a while: the drain must wait for them
  task automatic hold_records();
    records_hold = 1'b1;
    repeat (150 + $urandom_range(150)) @(negedge clk);
    if ((records.size() != 0) && (reference.reports.size() + reference.updates.size() == 0)) begin
      errors++;
      $display("MISMATCH every beat sent with %0d records held", records.size());
    end
    records_hold = 1'b0;
  endtask

  // SEQ_BASE loaded while drained and stopped: lower than the numbers
  // before it, close to the wrap, or anywhere
  task automatic load_seq_base(int round);
    logic [SEQ_W-1:0] base;
    wait_drained();
    while (!cfg_if.merger_idle || (records.size() != 0)) @(negedge clk);
    case (round % 3)
      0: base = stimulus.next_seq - SEQ_W'($urandom_range(100000, 1));
      1: base = -SEQ_W'($urandom_range(200, 8));
      default: base = SEQ_W'({$urandom, $urandom});
    endcase
    if (comes_before(base, stimulus.next_seq)) lower_loads++;
    stimulus.next_seq = base;
    seq_base          = base;
    seq_base_load     = 1'b1;
    @(negedge clk);
    seq_base_load = 1'b0;
    seq_base      = SEQ_W'({$urandom, $urandom});
    repeat ($urandom_range(4)) @(negedge clk);
  endtask

  // ==========================================================================
  // Main
  // ==========================================================================

  initial begin
    string test_name;
    int messages;

    if (!$value$plusargs("TEST=%s", test_name)) test_name = "random";
    if (!$value$plusargs("MESSAGES=%d", messages)) messages = 2000;
    stimulus.implied = $test$plusargs("IMPLIED");
    stimulus.wrap = $test$plusargs("WRAP");
    gate_on = $test$plusargs("GATE");

    for (int s = 0; s < NUM_SOURCES; s++) begin
      source_rate[s] = 100;
      source_hold[s] = 1'b0;
    end
    order_if.valid  = 1'b0;
    direct_if.valid = 1'b0;
    clear_counts();

    reset_engine(4);

    case (test_name)
      "random": begin
        run_random(messages, 6);
        wait_drained();
      end
      "reset": begin
        run_random(messages / 4, 6);
        repeat ($urandom_range(40)) @(negedge clk);
        reset_engine(3);
        run_random(messages / 4, 6);
        repeat ($urandom_range(5)) @(negedge clk);
        reset_engine(1);
        run_random(messages / 4, 6);
        wait_drained();
      end
      "directed": begin
        measure_latency(1'b0);
        measure_latency(1'b1);
        directed_walk();
        directed_skip();
        directed_late_entry();
        run_random(messages / 4, 20);
        wait_drained();
      end
      "seq_base": begin
        for (int round = 0; round < 6; round++) begin
          run_random(messages / 8, 6);
          load_seq_base(round);
        end
        run_random(messages / 8, 6);
        wait_drained();
        if (lower_loads < 2) begin
          errors++;
          $display("MISMATCH only %0d SEQ_BASE loads below the numbers before them", lower_loads);
        end
      end
      "implied": begin
        stimulus.implied = 1'b1;
        directed_implied_fill();
        directed_implied_stream();
        run_random(messages / 4, 20);
        wait_drained();
      end
      default: $fatal(1, "unknown test %s", test_name);
    endcase

    check_counts();
    $display("%0d messages, %0d reports and %0d updates checked in the last segment, %0d cycles",
             stimulus.messages_made, reports_seen, updates_seen, cycle);
    $display("%0d implied fill reports, %0d implied trades and %0d implied top updates in it",
             implied_reports_seen, implied_trades_seen, tops_seen);
    $display("%0d finished strobes in it, record-taken gate %s", finished_seen,
             gate_on ? "closed" : "open");
    $display("%0d sequence wraps, %0d lower SEQ_BASE loads", wraps_seen, lower_loads);
    if ((stimulus.wrap || (test_name == "seq_base")) && (wraps_seen == 0)) begin
      errors++;
      $display("MISMATCH no sequence number wrapped");
    end
    errors += reference.errors;
    if (errors == 0) begin
      $display("TEST PASSED");
    end else begin
      $display("TEST FAILED with %0d mismatches", errors);
      $error("merger test failed");
    end
    $finish;
  end

endmodule
