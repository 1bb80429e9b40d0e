// ============================================================================
// hsm_tb_env.svh : testbench environment, configuration and checking
// ============================================================================

// ----------------------------------------------------------------------------
// Register map
// ----------------------------------------------------------------------------
localparam int REG_ID              = 12'h000;
localparam int REG_CTRL            = 12'h004;
localparam int REG_STATUS          = 12'h008;
localparam int REG_PORT_ENABLE     = 12'h00C;
localparam int REG_LANE_ENABLE     = 12'h010;
localparam int REG_HOLD_WINDOW     = 12'h014;
localparam int REG_MAX_QUANTITY    = 12'h018;
localparam int REG_SEQ_BASE_LO     = 12'h020;
localparam int REG_SEQ_BASE_HI     = 12'h024;
localparam int REG_NEXT_SEQ_LO     = 12'h028;
localparam int REG_JRN_BASE_LO     = 12'h030;
localparam int REG_JRN_BASE_HI     = 12'h034;
localparam int REG_JRN_PAGES_LOG2  = 12'h038;
localparam int REG_JRN_IDLE_FLUSH  = 12'h03C;
localparam int REG_JRN_COMMIT_LO   = 12'h040;
localparam int REG_JRN_CONSUMER_LO = 12'h048;
localparam int REG_JRN_CONSUMER_HI = 12'h04C;
localparam int REG_JRN_STATUS      = 12'h050;
localparam int REG_JRN_RETRY       = 12'h054;
localparam int REG_KILL_SESSION    = 12'h060;
localparam int REG_SESS_INDEX      = 12'h080;
localparam int REG_SESS_DATA0      = 12'h084;
localparam int REG_SESS_FLAGS      = 12'h094;
localparam int REG_SESS_CMD        = 12'h098;
localparam int REG_INSTR_INDEX     = 12'h0A0;
localparam int REG_INSTR_BASE      = 12'h0A4;
localparam int REG_INSTR_REF       = 12'h0A8;
localparam int REG_INSTR_INFO      = 12'h0AC;
localparam int REG_INSTR_CMD       = 12'h0B0;
localparam int REG_INSTR_LEGS      = 12'h0B4;
localparam int REG_INSTR_STATUS    = 12'h0B8;
localparam int REG_CNT_RELEASED    = 12'h100;
localparam int REG_CNT_LATE        = 12'h108;
localparam int REG_CNT_STALL_JOURNAL = 12'h110;
localparam int REG_CNT_STALL_ROUTER  = 12'h118;
localparam int REG_CNT_REPORTS     = 12'h120;
localparam int REG_CNT_REJECTS     = 12'h128;
localparam int REG_CNT_FILLS       = 12'h130;
localparam int REG_CNT_MD_UPDATES  = 12'h138;

// ID: block code 0x4853, version 1.1
localparam logic [31:0] ID_VALUE   = 32'h4853_0101;

class hsm_tb_env;
  virtual hsm_tb_system_if sys;
  virtual hsm_tb_sink_if report_vif;
  virtual hsm_tb_sink_if md_vif;
  virtual hsm_tb_axi_if axi_vif;
  virtual hsm_tb_apb_if apb_vif;

  hsm_tb_config          config_;
  hsm_tb_port_driver     ports[PORTS];
  hsm_tb_dram            dram;
  hsm_tb_apb             apb;
  hsm_tb_output_monitor  report_monitor;
  hsm_tb_output_monitor  md_monitor;
  hsm_tb_journal_monitor journal;
  hsm_tb_sequencer_model sequencer;
  hsm_tb_book_model      book;
  hsm_tb_coverage        coverage;
  int errors;
  int mismatch_limit = 10;
  int reset_busy_cycles = 16;

  // Model whose phases follow the stimulus as it is sent, for the expected
  // outcome of a table write between runs. Without it the phases of config_
  // are taken, which holds only while no set-phase message has been sent.
  hsm_tb_book_model live_book;

  // Release order found by the last check, as queue indices
  int released[$];
  bit released_late[$];

  function new(virtual hsm_tb_system_if sys, virtual hsm_tb_source_if in_vifs[PORTS],
               virtual hsm_tb_sink_if report_vif, virtual hsm_tb_sink_if md_vif,
               virtual hsm_tb_axi_if axi_vif, virtual hsm_tb_apb_if apb_vif,
               int num_lanes, int lane_instruments, int lane_slots, bit [63:0] seed);
    this.sys = sys;
    this.report_vif = report_vif;
    this.md_vif = md_vif;
    this.axi_vif = axi_vif;
    this.apb_vif = apb_vif;
    config_ = new();
    config_.num_lanes = num_lanes;
    config_.lane_instruments = lane_instruments;
    config_.lane_slots = lane_slots;
    for (int l = 0; l < MAX_LANES; l++) config_.lane_enabled[l] = l < num_lanes;
    foreach (ports[p]) ports[p] = new(p, in_vifs[p], sys);
    dram = new(axi_vif, sys, seed ^ 64'hD7A1);
    apb = new(apb_vif);
    report_monitor = new("report", report_vif, sys, seed ^ 64'h5E70);
    md_monitor = new("market data", md_vif, sys, seed ^ 64'h3D11);
    journal = new(config_);
    sequencer = new(config_);
    book = new(config_);
    coverage = new();
    sequencer.coverage = coverage;
    book.coverage = coverage;
  endfunction

  // --------------------------------------------------------------------------
  // Agents
  // --------------------------------------------------------------------------
  task start();
    apb.idle();
    fork
      foreach (ports[p]) begin
        automatic int q = p;
        fork
          ports[q].run();
        join_none
      end
      dram.run();
      report_monitor.run();
      md_monitor.run();
      watch_ports();
    join_none
  endtask

  // Port-level views of full queues, backpressure and resets. A reset
  // finds an interface busy when it carried a beat or a burst in any of the
  // last reset_busy_cycles cycles.
  task watch_ports();
    bit running = 0;
    longint ports_seen = -1, outputs_seen = -1, journal_seen = -1;
    forever begin
      @(sys.monitor_cb);
      if (!sys.monitor_cb.rst_n) begin
        if (running)
          coverage.sample_reset(sys.monitor_cb.cycle - ports_seen <= reset_busy_cycles,
                                sys.monitor_cb.cycle - outputs_seen <= reset_busy_cycles,
                                sys.monitor_cb.cycle - journal_seen <= reset_busy_cycles);
        running = 0;
        ports_seen = -1;
        outputs_seen = -1;
        journal_seen = -1;
        continue;
      end
      running = 1;
      foreach (ports[p]) if (ports[p].driving) ports_seen = sys.monitor_cb.cycle;
      if (report_vif.sink_cb.tvalid === 1'b1 || md_vif.sink_cb.tvalid === 1'b1) outputs_seen = sys.monitor_cb.cycle;
      if (dram.outstanding != 0 || axi_vif.subordinate_cb.awvalid === 1'b1 || axi_vif.subordinate_cb.wvalid === 1'b1)
        journal_seen = sys.monitor_cb.cycle;
      foreach (ports[p])
        if (ports[p].driving && !ports[p].vif.source_cb.tready) coverage.sample_port_full(p);
      if (report_vif.sink_cb.tvalid && !report_monitor.ready) coverage.sample_backpressure(0);
      if (md_vif.sink_cb.tvalid && !md_monitor.ready) coverage.sample_backpressure(1);
      if (axi_vif.subordinate_cb.awvalid && !dram.aw_ready) coverage.sample_backpressure(2);
      if (axi_vif.subordinate_cb.wvalid && !dram.w_ready) coverage.sample_backpressure(3);
    end
  endtask

  task wait_cycles(int count);
    repeat (count) @(sys.monitor_cb);
  endtask

  task reset_engine(int cycles = 10);
    sys.drive_cb.rst_n <= 1'b0;
    repeat (cycles) @(sys.monitor_cb);
    sys.drive_cb.rst_n <= 1'b1;
    @(sys.monitor_cb);
    clear_state();
  endtask

  function void clear_state();
    foreach (ports[p]) begin
      ports[p].accepted.delete();
      ports[p].log.delete();
    end
    dram.completed.delete();
    dram.reset();
    report_monitor.beats.delete();
    report_monitor.cycles.delete();
    md_monitor.beats.delete();
    md_monitor.cycles.delete();
    journal.reset();
    sequencer.reset();
    sequencer.clear_events();
  endfunction

  // --------------------------------------------------------------------------
  // Tables and registers
  // --------------------------------------------------------------------------
  task write_session(int session);
    logic [127:0] entry = '0;
    entry[11:0] = 12'(config_.sess_firm[session]);
    entry[12]   = config_.sess_priv_control[session];
    entry[13]   = config_.sess_priv_firm[session];
    entry[35:16]  = 20'(config_.sess_interval[session]);
    entry[63:36]  = 28'(config_.sess_depth[session]);
    entry[127:64] = config_.sess_tat[session];
    apb.write(REG_SESS_INDEX, session);
    for (int w = 0; w < 4; w++) apb.write(REG_SESS_DATA0 + 4 * w, entry[32*w+:32]);
    apb.write(REG_SESS_FLAGS, {29'd0, config_.sess_killed[session], config_.sess_enabled[session],
                               config_.sess_configured[session]});
    apb.write(REG_SESS_CMD, 2);
    sequencer.note_session_write(session, sys.monitor_cb.cycle);
  endtask

  // INSTR_INFO of an entry; bits 15:14 are read-only
  function logic [31:0] instrument_info(table_entry_t value);
    return {18'd0, 1'(value.kind), 1'(value.configured), 2'(value.phase), 8'(value.local_index), 2'(value.lane)};
  endfunction

  task write_instrument(int instrument, bit expect_error = 0);
    table_entry_t value = config_.entry(instrument);
    apb.write(REG_INSTR_INDEX, instrument);
    apb.write(REG_INSTR_BASE, value.base);
    apb.write(REG_INSTR_REF, value.reference);
    if (value.kind == KIND_SPREAD) apb.write(REG_INSTR_LEGS, {6'd0, 10'(value.back), 6'd0, 10'(value.front)});
    apb.write(REG_INSTR_INFO, instrument_info(value));
    apb.write(REG_INSTR_CMD, 2, expect_error);
  endtask

  // --------------------------------------------------------------------------
  // Spread entries
  // --------------------------------------------------------------------------
  function void current_phases(ref int phase_now[INSTRUMENTS]);
    for (int i = 0; i < INSTRUMENTS; i++) phase_now[i] = live_book != null ? live_book.phase[i] : config_.instr_phase[i];
  endfunction

  // Outcome that the rules give for writing value to instrument now
  function int expected_table_status(int instrument, table_entry_t value, bit stopped);
    int phase_now[INSTRUMENTS];
    current_phases(phase_now);
    return config_.table_status(instrument, value, stopped, phase_now);
  endfunction

  // First local index of a lane that no configured instrument uses
  function int free_local_index(int lane);
    bit used[int];
    for (int i = 0; i < INSTRUMENTS; i++) if (config_.instr_configured[i] && config_.instr_lane[i] == lane)
      used[config_.instr_local[i]] = 1;
    for (int l = 0; l < config_.lane_instruments; l++) if (!used.exists(l)) return l;
    return config_.lane_instruments - 1;
  endfunction

  // Entry of a new spread on the front leg's lane. Its band is centred on
  // base(front) - base(back), so the level constant is 128 - shift.
  function table_entry_t spread_entry(int spread, int front, int back, int shift = 0, int phase = PHASE_PREOPEN);
    table_entry_t value;
    value.configured  = 1;
    value.lane        = config_.instr_lane[front];
    value.local_index = config_.instr_configured[spread] && config_.instr_lane[spread] == value.lane ?
                        config_.instr_local[spread] : free_local_index(value.lane);
    value.base        = config_.instr_base[front] - config_.instr_base[back] - 128 + shift;
    value.reference   = value.base + 128;
    value.phase       = phase;
    value.kind        = KIND_SPREAD;
    value.front       = front;
    value.back        = back;
    return value;
  endfunction

  // One INSTR_CMD write, with INSTR_STATUS and PSLVERR checked against the
  // rules. An accepted write reaches the live model at once and the checking
  // model from the next sequence number (NEXT_SEQ, read while stopped).
  task write_entry(int instrument, table_entry_t value, output int status, output bit error,
                   input longint first_seq = -1);
    logic [31:0] data;
    logic [31:0] unused;
    logic [63:0] next_seq;
    table_entry_t previous = config_.entry(instrument);
    int expected;
    bit stopped;

    apb.read(REG_STATUS, data);
    stopped = data[0];
    expected = expected_table_status(instrument, value, stopped);

    apb.write(REG_INSTR_INDEX, instrument);
    apb.write(REG_INSTR_BASE, value.base);
    apb.write(REG_INSTR_REF, value.reference);
    apb.write(REG_INSTR_LEGS, {6'd0, 10'(value.back < 0 ? 0 : value.back), 6'd0, 10'(value.front < 0 ? 0 : value.front)});
    apb.write(REG_INSTR_INFO, instrument_info(value));
    apb.access(1, REG_INSTR_CMD, 2, unused, error);
    apb.read(REG_INSTR_STATUS, data);
    status = int'(data[3:0]);

    if (status != expected || error != (expected != TBL_OK) || data[31:4] != 0) begin
      $error("table: write of instrument %0d gave INSTR_STATUS %08h and PSLVERR %0b, expected status %0d",
             instrument, data, error, expected);
      errors++;
    end
    if (expected != TBL_OK) return;

    config_.set_entry(instrument, value);
    if (live_book != null) live_book.apply_table_write(instrument, value);
    if (first_seq < 0) begin
      apb.read64(REG_NEXT_SEQ_LO, next_seq);
      first_seq = longint'(next_seq);
    end
    book.note_table_write(64'(first_seq), instrument, previous, value);
  endtask

  task write_spread(int spread, int front, int back, output int status, output bit error);
    write_entry(spread, spread_entry(spread, front, back), status, error);
  endtask

  // Removal clears configured and keeps the rest of the entry
  task remove_spread(int spread, output int status, output bit error);
    table_entry_t value = config_.entry(spread);
    value.configured = 0;
    write_entry(spread, value, status, error);
  endtask

  // Read an entry back through the window, links included
  task read_entry(int instrument, output table_entry_t value, output logic [1:0] link_valid, output int link0,
                  output int link1);
    logic [31:0] data;
    apb.write(REG_INSTR_INDEX, instrument);
    apb.write(REG_INSTR_CMD, 1);
    apb.read(REG_INSTR_BASE, data);
    value.base = int'(data);
    apb.read(REG_INSTR_REF, data);
    value.reference = int'(data);
    apb.read(REG_INSTR_INFO, data);
    value.lane        = int'(data[1:0]);
    value.local_index = int'(data[9:2]);
    value.phase       = int'(data[11:10]);
    value.configured  = data[12];
    value.kind        = int'(data[13]);
    link_valid        = data[15:14];
    apb.read(REG_INSTR_LEGS, data);
    link0 = int'(data[9:0]);
    link1 = int'(data[25:16]);
    value.front = value.kind == KIND_SPREAD ? link0 : -1;
    value.back  = value.kind == KIND_SPREAD ? link1 : -1;
  endtask

  task write_consumer(longint consumer);
    apb.write(REG_JRN_CONSUMER_LO, consumer[31:0]);
    apb.write(REG_JRN_CONSUMER_HI, consumer[63:32]);
    config_.jrn_consumer = consumer;
  endtask

  // Load every register and table from config_, then set RUN
  task configure(bit run = 1, bit instruments = 1);
    logic [31:0] value;
    apb.read(REG_ID, value);
    if (value !== ID_VALUE) begin
      $error("registers: ID %08h", value);
      errors++;
    end
    apb.write(REG_PORT_ENABLE, config_.port_enable_mask);
    begin
      int mask = 0;
      for (int l = 0; l < MAX_LANES; l++) if (config_.lane_enabled[l]) mask |= 1 << l;
      apb.write(REG_LANE_ENABLE, mask);
    end
    apb.write(REG_HOLD_WINDOW, config_.hold_window);
    apb.write(REG_MAX_QUANTITY, config_.max_quantity);
    apb.write(REG_SEQ_BASE_LO, config_.seq_base[31:0]);
    apb.write(REG_SEQ_BASE_HI, config_.seq_base[63:32]);
    apb.write(REG_JRN_BASE_LO, config_.jrn_base[31:0]);
    apb.write(REG_JRN_BASE_HI, config_.jrn_base[63:32]);
    apb.write(REG_JRN_PAGES_LOG2, config_.jrn_pages_log2);
    apb.write(REG_JRN_IDLE_FLUSH, config_.jrn_idle_flush);
    write_consumer(config_.jrn_consumer);
    for (int s = 0; s < 4096; s++) if (config_.sess_configured[s]) write_session(s);
    if (instruments) load_instruments();
    book.table_writes.delete();
    book.reset();
    if (run) apb.write(REG_CTRL, 1);
  endtask

  // Outrights first, then spreads, each spread checked against the rules
  // on the table built so far
  task load_instruments();
    hsm_tb_config built = new config_;
    int phase_now[INSTRUMENTS];
    for (int i = 0; i < INSTRUMENTS; i++) begin
      phase_now[i] = config_.instr_phase[i];
      if (config_.is_spread(i)) built.instr_configured[i] = 0;
    end
    for (int i = 0; i < INSTRUMENTS; i++) if (config_.instr_configured[i] && !config_.is_spread(i)) write_instrument(i);
    for (int i = 0; i < INSTRUMENTS; i++) if (config_.is_spread(i)) begin
      logic [31:0] data;
      int expected = built.table_status(i, config_.entry(i), 1, phase_now);
      if (expected != TBL_OK) begin
        $error("table: spread %0d of the configuration breaks rule %0d", i, expected);
        errors++;
      end
      built.set_entry(i, config_.entry(i));
      write_instrument(i, expected != TBL_OK);
      apb.read(REG_INSTR_STATUS, data);
      if (int'(data) != expected) begin
        $error("table: spread %0d gave INSTR_STATUS %08h, expected %0d", i, data, expected);
        errors++;
      end
    end
  endtask

  // --------------------------------------------------------------------------
  // Standard setup: sessions on every port, instruments across the lanes
  // --------------------------------------------------------------------------
  function void standard_tables(int sessions_per_port = 8, int instruments = 64, int start_phase = PHASE_OPEN);
    for (int p = 0; p < PORTS; p++)
      for (int k = 0; k < sessions_per_port; k++) begin
        int session = p * 256 + k;
        config_.add_session(session, 1 + (session % 5), k == 0, k < 2);
      end
    for (int i = 0; i < instruments; i++) begin
      int lane = i % config_.num_lanes;
      int local_index = i / config_.num_lanes;
      int base = 1000 + 400 * i - 20000;
      config_.add_instrument(i, lane, local_index, base, base + 128, start_phase);
    end
  endfunction

  // Strip s holds outrights A to D at 8s to 8s + 3, the spreads A-B, B-C and
  // C-D at 8s + 4 to 8s + 6 and an outright without spreads at 8s + 7, on
  // lane s mod lanes. The leg step is positive on some strips, so their
  // spreads trade at negative prices. Everything starts outside OPEN, and a
  // set-phase of all instruments to OPEN activates the relations.
  function void strip_tables(int sessions_per_port = 8, int start_phase = PHASE_PREOPEN);
    int next_local[MAX_LANES];
    int step[8]  = '{-90, -40, -10, 0, 15, 40, 75, 120};
    int shift[8] = '{0, 6, -9, 0, 17, -4, 30, -25};
    for (int p = 0; p < PORTS; p++)
      for (int k = 0; k < sessions_per_port; k++) begin
        int session = p * 256 + k;
        config_.add_session(session, 1 + (session % 5), k == 0, k < 2);
      end
    for (int s = 0; s < 8; s++) begin
      int lane = s % config_.num_lanes;
      int first = 8 * s;
      for (int k = 0; k < 4; k++) begin
        int base = 2000 * s - 7000 + step[s] * k;
        config_.add_instrument(first + k, lane, next_local[lane]++, base, base + 128, start_phase);
      end
      for (int k = 0; k < 3; k++) begin
        int front = first + k;
        int back = first + k + 1;
        int base = config_.instr_base[front] - config_.instr_base[back] - 128 + shift[s] + k;
        config_.add_spread(first + 4 + k, front, back, next_local[lane]++, base, start_phase);
      end
      config_.add_instrument(first + 7, lane, next_local[lane]++, 2000 * s - 6000, 2000 * s - 5872, start_phase);
    end
  endfunction

  // --------------------------------------------------------------------------
  // Drain
  // --------------------------------------------------------------------------
  function bit ports_empty();
    foreach (ports[p]) if (ports[p].pending.size() > 0 || ports[p].driving) return 0;
    return 1;
  endfunction

  // Wait for every port to drain and the outputs to stay quiet
  task drain(int quiet_cycles = 400, longint limit = 2_000_000);
    longint start = sys.monitor_cb.cycle;
    int quiet = 0;
    int last_reports = -1, last_md = -1, last_bursts = -1;
    // A mass-cancel scan that matches nothing is silent for up to
    // 17 x LANE_SLOTS / 64 cycles, so quiet must outlast it
    if (quiet_cycles < config_.lane_slots / 3 + 200) quiet_cycles = config_.lane_slots / 3 + 200;
    while (quiet < quiet_cycles) begin
      @(sys.monitor_cb);
      move_bursts();
      if (!ports_empty() || report_monitor.beats.size() != last_reports ||
          md_monitor.beats.size() != last_md || dram.bursts_seen != last_bursts || dram.outstanding != 0) begin
        quiet = 0;
        last_reports = report_monitor.beats.size();
        last_md = md_monitor.beats.size();
        last_bursts = dram.bursts_seen;
      end else begin
        quiet++;
      end
      if (sys.monitor_cb.cycle - start > limit) begin
        $error("drain: engine still busy after %0d cycles", limit);
        errors++;
        break;
      end
    end
    move_bursts();
  endtask

  function void move_bursts();
    while (dram.completed.size() > 0) journal.take(dram.completed.pop_front(), config_.jrn_consumer);
  endfunction

  // --------------------------------------------------------------------------
  // Check everything seen against the models
  // --------------------------------------------------------------------------
  function void run_models();
    accepted_t merged[$];
    logic [255:0] records[$];

    // Ingress in port order, with injected kills placed from the journal
    move_bursts();
    journal.stream(records);
    sequencer.reset(1);
    foreach (ports[p]) begin
      foreach (ports[p].log[i]) coverage.sample_message(int'(ports[p].log[i].msg.kind));
      sequencer.replay_port(p, ports[p].log, records);
    end

    // Release order from the journal
    sequencer.check_release(records, released, released_late);
    begin
      longint release_cycles[$];
      longint first_cycle[longint];
      foreach (report_monitor.beats[i]) begin
        report_t report = report_monitor.beats[i];
        longint n = longint'(report.global_seq) - config_.seq_base;
        if (!first_cycle.exists(n)) first_cycle[n] = report_monitor.cycles[i];
      end
      foreach (released[n]) release_cycles.push_back(first_cycle.exists(n) ? first_cycle[n] : 64'h7FFF_FFFF_FFFF_FFFF);
      sequencer.mark_late_candidates(released, release_cycles);
      sequencer.check_late(released, released_late);
      sequencer.cover_releases(released, release_cycles);
    end

    // Book in release order
    book.reset();
    foreach (released[n]) begin
      queued_t item = sequencer.queued[released[n]];
      book.process(item.msg, item.verdict, item.firm, item.priv_firm, 64'(config_.seq_base + n), released_late[n]);
      if (item.msg.kind == MSG_ADD) coverage.sample_fills(book.last_fills, book.last_levels_swept);
    end
    book.check_all();
  endfunction

  function void compare_outputs();
    int shown = 0;
    int count = report_monitor.beats.size() > book.reports.size() ? report_monitor.beats.size() : book.reports.size();
    for (int i = 0; i < count; i++) begin
      report_t got, want;
      if (i >= report_monitor.beats.size()) begin
        $error("report %0d missing: expected %s", i, report_diff('0, book.reports[i]));
        errors++;
        break;
      end
      if (i >= book.reports.size()) begin
        got = report_monitor.beats[i];
        $error("report %0d unexpected: type %0d seq %0d", i, got.kind, got.global_seq);
        errors++;
        break;
      end
      got = report_monitor.beats[i];
      want = book.reports[i];
      coverage.sample_report(got);
      if (got !== want) begin
        errors++;
        if (shown++ < mismatch_limit)
          $error("report %0d type %0d reason %0d seq %0d (got/expected):%s", i, want.kind, want.reason, want.global_seq,
                 report_diff(got, want));
      end
    end
    count = md_monitor.beats.size() > book.updates.size() ? md_monitor.beats.size() : book.updates.size();
    shown = 0;
    for (int i = 0; i < count; i++) begin
      md_t got, want;
      if (i >= md_monitor.beats.size()) begin
        $error("market data %0d missing: expected%s", i, md_diff('0, book.updates[i]));
        errors++;
        break;
      end
      if (i >= book.updates.size()) begin
        got = md_monitor.beats[i];
        $error("market data %0d unexpected: type %0d seq %0d", i, got.kind, got.global_seq);
        errors++;
        break;
      end
      got = md_monitor.beats[i];
      want = book.updates[i];
      coverage.sample_md(got);
      if (got !== want) begin
        errors++;
        if (shown++ < mismatch_limit)
          $error("market data %0d type %0d seq %0d (got/expected):%s", i, want.kind, want.global_seq, md_diff(got, want));
      end
    end
  endfunction

  function int check_all();
    run_models();
    compare_outputs();
    return errors + sequencer.errors + book.errors + journal.errors;
  endfunction

  function void summary(string name);
    $display("%s: %0d messages released, %0d reports, %0d updates, %0d journal bursts, %0d open orders",
             name, released.size(), report_monitor.beats.size(), md_monitor.beats.size(), dram.bursts_seen,
             book.open_orders());
    $display("%s: coverage messages %0.0f%%, rejects %0.0f%%, cancels %0.0f%%, phases %0.0f%%, fills %0.0f%%, full ports %0.0f%%, backpressure %0.0f%%, auctions %0.0f%%",
             name, coverage.message_cg.get_coverage(), coverage.reject_cg.get_coverage(),
             coverage.cancel_cg.get_coverage(), coverage.phase_cg.get_coverage(), coverage.fill_cg.get_coverage(),
             coverage.port_full_cg.get_coverage(), coverage.backpressure_cg.get_coverage(),
             coverage.auction_cg.get_coverage());
    if (book.implied_fill_count + book.implied_top_beats > 0)
      $display("%s: %0d implied fills, %0d implied top beats; coverage roles %0.0f%%, STP %0.0f%%, tops %0.0f%%", name,
               book.implied_fill_count, book.implied_top_beats, coverage.implied_fill_cg.get_coverage(),
               coverage.implied_stp_cg.get_coverage(), coverage.implied_top_cg.get_coverage());
  endfunction
endclass
