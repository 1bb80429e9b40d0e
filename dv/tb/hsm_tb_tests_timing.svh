// ============================================================================
// hsm_tb_tests_timing.svh : top-level test of register access timing
// ============================================================================

class hsm_tb_tests_timing extends hsm_tb_tests_figures;

  // Wait states of the interface specification, register access timing
  localparam int WRITE_WAITS      = 0;
  localparam int GROUP_WAITS      = 1;
  localparam int READ_WAITS       = 1;
  localparam int INSTR_WAITS      = 2;
  localparam int SESS_WRITE_WAITS = 2;
  localparam int SESS_READ_WAITS  = 4;
  localparam int HOLD_OFF_MAX     = 4;

  localparam int GROUP_BASE = 12'h200;

  // ID fields, checked one by one against the map
  localparam int ID_BLOCK_CODE = 16'h4853;
  localparam int ID_MAJOR      = 1;
  localparam int ID_MINOR      = 1;

  // Held outputs: cycles of reads in each hold, and the wait after which
  // the outputs are released so that a stuck read still completes
  localparam int HOLD_CYCLES    = 4000;
  localparam int SETTLE_CYCLES  = 1500;
  localparam int RELEASE_WAITS  = 2000;
  localparam int PREOPEN_COUNT  = 40;

  // Direct path entries between the router and the market-data pins: the
  // direct event FIFO, the market-data queue and the output buffer
  localparam int DIRECT_BUFFER = 16 + 4 + 2;

  // Last transfer seen on the pins
  int last_waits;
  int transfers;
  int pending_waits;

  // Held-output reads
  int  instrument_reads;
  int  instrument_waits_most;
  bit  outputs_released_early;
  bit  new_phase_seen[INSTRUMENTS];
  hsm_tb_random picks;

  function new(hsm_tb_env env, bit [63:0] seed);
    super.new(env, seed);
    picks = new(seed ^ 64'h1D5E);
  endfunction

  // ==========================================================================
  // Pin monitor
  // ==========================================================================

  // Sampled at the falling edge, where the requester's outputs and PREADY
  // are both settled
  task watch_apb();
    forever begin
      @(negedge env.apb_vif.clk);
      if (env.apb_vif.psel && env.apb_vif.penable) begin
        if (env.apb_vif.pready) begin
          last_waits    = pending_waits;
          pending_waits = 0;
          transfers++;
        end else begin
          pending_waits++;
        end
      end
    end
  endtask

  function void expect_waits(string what, int address, int want);
    expect_range(what, address, want, want);
  endfunction

  function void expect_range(string what, int address, int low, int high);
    if (last_waits < low || last_waits > high) begin
      $error("apb timing: %s %03h took %0d wait states, expected %0d to %0d", what, address,
             last_waits, low, high);
      failures++;
    end
  endfunction

  task timed_read(int address, int want, output logic [31:0] data);
    env.apb.read(address, data);
    expect_waits("read", address, want);
  endtask

  task timed_write(int address, logic [31:0] data, int want, bit expect_error = 0);
    env.apb.write(address, data, expect_error);
    expect_waits("write", address, want);
  endtask

  // ==========================================================================
  // Register map
  // ==========================================================================

  // Every address of the map, with the write-only registers last
  function void map_addresses(output int addresses[$]);
    addresses.delete();
    for (int a = 12'h000; a <= 12'h054; a += 4) addresses.push_back(a);
    for (int a = 12'h080; a <= 12'h094; a += 4) addresses.push_back(a);
    for (int a = 12'h0A0; a <= 12'h0AC; a += 4) addresses.push_back(a);
    for (int a = 12'h100; a < 12'h140; a += 4) addresses.push_back(a);
    for (int p = 0; p < PORTS; p++) begin
      for (int k = 0; k < 8; k++) addresses.push_back(GROUP_BASE + 32 * p + 4 * k);
    end
    for (int l = 0; l < MAX_LANES; l++) begin
      for (int k = 0; k < 12; k++) addresses.push_back(12'h400 + 64 * l + 4 * k);
    end
    addresses.push_back(REG_KILL_SESSION);
    addresses.push_back(REG_SESS_CMD);
    addresses.push_back(REG_INSTR_CMD);
  endfunction

  // Each register is read, and written back with the value read, so the
  // walk changes nothing. A write below 0x200 completes at once, a write to
  // the counter groups after one wait state, and every read after one.
  task walk_map();
    int addresses[$];
    logic [31:0] value;
    map_addresses(addresses);
    foreach (addresses[n]) begin
      int address = addresses[n];
      timed_read(address, READ_WAITS, value);
      if (address inside {REG_KILL_SESSION, REG_SESS_CMD, REG_INSTR_CMD}) continue;
      if (address == REG_JRN_CONSUMER_LO) begin
        logic [31:0] high;
        timed_read(REG_JRN_CONSUMER_HI, READ_WAITS, high);
        timed_write(address, value, WRITE_WAITS);
        timed_write(REG_JRN_CONSUMER_HI, high, WRITE_WAITS);
        continue;
      end
      if (address == REG_JRN_CONSUMER_HI) continue;
      timed_write(address, value, address >= GROUP_BASE ? GROUP_WAITS : WRITE_WAITS);
    end

    // Commands of 0 and 3 start no table access
    foreach (addresses[n]) begin
      if (addresses[n] inside {REG_SESS_CMD, REG_INSTR_CMD}) begin
        timed_write(addresses[n], 0, WRITE_WAITS);
        timed_write(addresses[n], 3, WRITE_WAITS);
      end
    end
  endtask

  // ==========================================================================
  // Table windows
  // ==========================================================================

  // Sessions above those of the standard tables carry no traffic, and
  // writing back what was read leaves them as they were
  function int spare_session(int port, int index);
    return port * 256 + 128 + index;
  endfunction

  task session_access(int session, int read_waits_low, int read_waits_high, int write_waits_low,
                      int write_waits_high, ref int held);
    timed_write(REG_SESS_INDEX, session, WRITE_WAITS);
    env.apb.write(REG_SESS_CMD, 1);
    expect_range("SESS_CMD read of session", session, read_waits_low, read_waits_high);
    held = last_waits - SESS_READ_WAITS;
    env.apb.write(REG_SESS_CMD, 2);
    expect_range("SESS_CMD write of session", session, write_waits_low, write_waits_high);
    if (last_waits - SESS_WRITE_WAITS > held) held = last_waits - SESS_WRITE_WAITS;
  endtask

  task instrument_access(int instrument, bit write_back);
    timed_write(REG_INSTR_INDEX, instrument, WRITE_WAITS);
    timed_write(REG_INSTR_CMD, 1, INSTR_WAITS);
    if (write_back) timed_write(REG_INSTR_CMD, 2, INSTR_WAITS);
  endtask

  function logic [31:0] instrument_info(int instrument, int phase);
    return {19'd0, env.config_.instr_configured[instrument], 2'(phase),
            8'(env.config_.instr_local[instrument]), 2'(env.config_.instr_lane[instrument])};
  endfunction

  // Timed window read of one instrument against the model's entry. A phase
  // change that is still in flight may show either phase, but once the new
  // phase has been read the old one must not come back.
  task check_instrument(int instrument, int old_phase, int new_phase);
    logic [31:0] base, reference_price, info;
    timed_write(REG_INSTR_INDEX, instrument, WRITE_WAITS);
    timed_write(REG_INSTR_CMD, 1, INSTR_WAITS);
    instrument_reads++;
    if (last_waits > instrument_waits_most) instrument_waits_most = last_waits;
    timed_read(REG_INSTR_BASE, READ_WAITS, base);
    timed_read(REG_INSTR_REF, READ_WAITS, reference_price);
    timed_read(REG_INSTR_INFO, READ_WAITS, info);

    if (base !== 32'(env.config_.instr_base[instrument]) ||
        reference_price !== 32'(env.config_.instr_ref[instrument])) begin
      $error("instrument %0d: base %08h reference %08h, expected %08h %08h", instrument, base, reference_price,
             32'(env.config_.instr_base[instrument]), 32'(env.config_.instr_ref[instrument]));
      failures++;
    end
    if (info === instrument_info(instrument, new_phase)) begin
      if (new_phase != old_phase) new_phase_seen[instrument] = 1;
    end else if (info !== instrument_info(instrument, old_phase) || new_phase_seen[instrument]) begin
      $error("instrument %0d: info %08h, expected %08h%s", instrument, info, instrument_info(instrument, new_phase),
             new_phase_seen[instrument] ? " (new phase read before)" : $sformatf(" or %08h",
             instrument_info(instrument, old_phase)));
      failures++;
    end
  endtask

  // ==========================================================================
  // Test
  // ==========================================================================

  task apb_timing();
    int held;
    int held_most = 0;
    int held_count = 0;
    int accesses = 0;
    int port = 5;
    int messages = 1500;
    void'($value$plusargs("MESSAGES=%d", messages));

    fork
      watch_apb();
    join_none

    // Stopped: every register and both windows at their fixed timing
    env.config_.hold_window = 60;
    env.standard_tables(8, 64);
    traffic.sessions_per_port = 8;
    traffic.instruments = 64;
    env.reset_engine();
    env.configure(0);
    walk_map();
    for (int p = 0; p < PORTS; p += 3) begin
      session_access(spare_session(p, p), SESS_READ_WAITS, SESS_READ_WAITS, SESS_WRITE_WAITS,
                     SESS_WRITE_WAITS, held);
    end
    for (int i = 0; i < 64; i += 7) instrument_access(i, 1);
    timed_write(REG_INSTR_INDEX, 3, WRITE_WAITS);
    timed_write(REG_CTRL, 1, WRITE_WAITS);
    timed_write(REG_INSTR_CMD, 2, WRITE_WAITS, 1);

    // Running: one port at line rate, its spare sessions read and written
    // while its decode stage is busy
    traffic.restart(now_ns() + 300, seed, seed ^ 64'hA5A5);
    traffic.gap_max_ns = 1;
    for (int i = 0; i < messages; i++) traffic.random_add(port, traffic.pick_session(port));
    while (!env.ports_empty()) begin
      session_access(spare_session(port, accesses % 64), SESS_READ_WAITS,
                     SESS_READ_WAITS + HOLD_OFF_MAX, SESS_WRITE_WAITS,
                     SESS_WRITE_WAITS + HOLD_OFF_MAX, held);
      accesses++;
      if (held > 0) held_count++;
      if (held > held_most) held_most = held;
    end
    traffic.heartbeats_all();
    wait_sent();

    // Instrument reads while messages flow
    for (int i = 0; i < 64; i += 9) begin
      traffic.random_add(port, traffic.pick_session(port));
      check_instrument(i, env.config_.instr_phase[i], env.config_.instr_phase[i]);
    end
    traffic.heartbeats_all();
    wait_sent();

    $display("apb_timing: %0d transfers, %0d session accesses under traffic, %0d held off, most %0d cycles",
             transfers, accesses, held_count, held_most);
    expect_true(accesses > 0, "session accesses ran under traffic");
    expect_true(held_count > 0, "a session access was held off by traffic");
    finish_check("apb_timing");

    held_outputs();
  endtask

  // ==========================================================================
  // Instrument reads with the outputs held
  // ==========================================================================

  // Opens the outputs if a read waits far past its bound, so that a design
  // that holds the read behind the outputs fails here instead of hanging
  task release_valve();
    forever begin
      @(negedge env.apb_vif.clk);
      if (pending_waits > RELEASE_WAITS && !outputs_released_early) begin
        $error("apb timing: INSTR_CMD read still waiting after %0d cycles, outputs released", pending_waits);
        failures++;
        outputs_released_early = 1;
        env.report_monitor.ready_percent = 100;
        env.md_monitor.ready_percent = 100;
        env.dram.aw_ready_percent = 100;
        env.dram.w_ready_percent = 100;
      end
    end
  endtask

  function void hold_outputs(bit reports, bit market_data, bit journal = 0);
    env.report_monitor.ready_percent = reports ? 0 : 100;
    env.md_monitor.ready_percent = market_data ? 0 : 100;
    env.dram.aw_ready_percent = journal ? 0 : 100;
    env.dram.w_ready_percent = journal ? 0 : 100;
  endfunction

  // Random instruments are read for HOLD_CYCLES. Each held channel must
  // have a beat waiting in every one of those cycles, and where the engine
  // is backed up to the sequencer nothing may be released meanwhile.
  task reads_while_held(string what, bit reports, bit market_data, bit sequencer_stalled, int old_phase[],
                        int new_phase[], bit journal = 0);
    longint start, elapsed;
    longint report_stalled = env.report_monitor.stalled_cycles;
    longint md_stalled = env.md_monitor.stalled_cycles;
    logic [63:0] released_before, released_after, journal_before, journal_after;
    int reads = instrument_reads;
    int accepted = 0;

    env.apb.read64(REG_CNT_RELEASED, released_before);
    env.apb.read64(REG_CNT_STALL_JOURNAL, journal_before);
    start = env.sys.monitor_cb.cycle;
    while (env.sys.monitor_cb.cycle - start < HOLD_CYCLES) begin
      int instrument = picks.below(traffic.instruments);
      check_instrument(instrument, old_phase[instrument], new_phase[instrument]);
    end
    elapsed = env.sys.monitor_cb.cycle - start;
    env.apb.read64(REG_CNT_RELEASED, released_after);
    env.apb.read64(REG_CNT_STALL_JOURNAL, journal_after);
    foreach (env.ports[p]) foreach (env.ports[p].log[i]) accepted += env.ports[p].log[i].msg.kind != MSG_HEARTBEAT;

    $display("apb_timing: %s, %0d instrument reads in %0d cycles, stalled report %0d, market data %0d, journal %0d, released %0d to %0d of %0d accepted",
             what, instrument_reads - reads, elapsed, env.report_monitor.stalled_cycles - report_stalled,
             env.md_monitor.stalled_cycles - md_stalled, journal_after - journal_before, released_before,
             released_after, accepted);
    if (journal)
      expect_true(journal_after - journal_before >= 64'(elapsed * 9 / 10),
                  $sformatf("%s: journal held a release through the hold", what));
    if (sequencer_stalled)
      expect_true(released_after == released_before && released_after < 64'(accepted),
                  $sformatf("%s: no release during the hold, with accepted messages waiting", what));
    if (reports)
      expect_true(env.report_monitor.stalled_cycles - report_stalled >= elapsed - 2,
                  $sformatf("%s: report channel held with a beat waiting", what));
    if (market_data)
      expect_true(env.md_monitor.stalled_cycles - md_stalled >= elapsed - 2,
                  $sformatf("%s: market-data channel held with a beat waiting", what));
  endtask

  // Instruments 0 to PREOPEN_COUNT - 1 collect crossed orders in PREOPEN
  // while traffic backs up behind the held outputs. An all-instruments
  // change to OPEN is then held in its direct pass by both channels, and in
  // its uncrosses by the report channel alone. The journal is held last.
  task held_outputs();
    int old_phase[] = new[INSTRUMENTS];
    int new_phase[] = new[INSTRUMENTS];
    logic [47:0] walk_client;
    logic [63:0] next_seq;
    int walk_index = -1;
    int walk_phase_updates = 0;
    int messages = 1200;
    void'($value$plusargs("HELD_MESSAGES=%d", messages));

    fork
      release_valve();
    join_none

    // Tables with a block of PREOPEN instruments
    for (int i = 0; i < PREOPEN_COUNT; i++) env.config_.instr_phase[i] = PHASE_PREOPEN;
    env.reset_engine();
    env.configure();
    traffic.restart(now_ns() + 300, seed ^ 64'h4E1D, seed ^ 64'h7A11, 64'h20_0000);
    traffic.gap_max_ns = 4;
    traffic.skew_max_ns = 40;
    traffic.control_percent = 0;
    traffic.phase_percent = 0;

    // A mass-cancel draw that fails falls through to a set-reference
    // message, so mass cancels are off too to keep the references fixed
    traffic.mass_percent = 0;
    foreach (old_phase[i]) old_phase[i] = env.config_.instr_phase[i];
    new_phase = old_phase;

    // Traffic backed up to the sequencer
    hold_outputs(1, 1);
    for (int i = 0; i < messages; i++) begin
      traffic.random_message();
      if (i % 64 == 63) traffic.heartbeats_all();
    end
    env.wait_cycles(SETTLE_CYCLES);
    reads_while_held("traffic, both channels held", 1, 1, 1, old_phase, new_phase);
    hold_outputs(0, 0);
    traffic.heartbeats_all();
    wait_sent();
    env.drain();

    // All-instruments walk to OPEN, held in its direct pass
    hold_outputs(1, 1);
    begin
      msg_t walk = traffic.control(0, ACTION_PHASE, 0, 1, PHASE_OPEN);
      walk_client = walk.client_id;
      traffic.send(walk, 0);
    end
    foreach (new_phase[i]) new_phase[i] = traffic.shadow_book.phase[i];
    for (int i = 0; i < 300; i++) begin
      traffic.random_message();
      if (i % 64 == 63) traffic.heartbeats_all();
    end
    traffic.heartbeats_all();
    env.wait_cycles(SETTLE_CYCLES);
    env.apb.read64(REG_NEXT_SEQ_LO, next_seq);
    reads_while_held("walk, both channels held", 1, 1, 1, old_phase, new_phase);

    // The same walk held in its uncrosses
    hold_outputs(1, 0);
    reads_while_held("walk, report channel held", 1, 0, 0, old_phase, new_phase);

    // Release, then every entry against the table after the walk
    env.report_monitor.ready_percent = 80;
    env.md_monitor.ready_percent = 80;
    traffic.heartbeats_all();
    wait_sent();
    env.drain();
    for (int i = 0; i < traffic.instruments; i++) check_instrument(i, new_phase[i], new_phase[i]);

    // Journal held with both channels, then alone. Either may be the one
    // that stops the sequencer in the first hold, so only the second
    // checks the journal stall count.
    hold_outputs(1, 1, 1);
    for (int i = 0; i < 600; i++) begin
      traffic.random_message();
      if (i % 64 == 63) traffic.heartbeats_all();
    end
    env.wait_cycles(SETTLE_CYCLES);
    reads_while_held("journal and both channels held", 1, 1, 1, new_phase, new_phase);
    hold_outputs(0, 0, 1);
    env.wait_cycles(SETTLE_CYCLES);
    reads_while_held("journal held", 0, 0, 1, new_phase, new_phase, 1);
    hold_outputs(0, 0);
    traffic.heartbeats_all();
    wait_sent();
    env.drain();

    $display("apb_timing: %0d instrument reads in all, most %0d wait states", instrument_reads,
             instrument_waits_most);
    finish_check("apb_timing held outputs");

    // The walk was released before its held reads, and its phase updates
    // alone overflow the direct path, so it was still walking
    foreach (env.released[n])
      if (env.sequencer.queued[env.released[n]].msg.client_id == walk_client) walk_index = n;
    foreach (env.book.updates[i])
      if (walk_index >= 0 && env.book.updates[i].kind == MD_PHASE &&
          env.book.updates[i].global_seq == 64'(env.config_.seq_base + walk_index))
        walk_phase_updates++;
    $display("apb_timing: walk is message %0d with %0d phase updates, next sequence number %0d at the hold",
             walk_index, walk_phase_updates, next_seq - env.config_.seq_base);
    expect_true(walk_index >= 0 && next_seq - env.config_.seq_base > 64'(walk_index),
                "walk released before the held reads");
    expect_true(walk_phase_updates > DIRECT_BUFFER, "walk phase updates exceed the direct path buffers");
    expect_true(!outputs_released_early, "outputs held for every hold");
  endtask

  // ==========================================================================
  // ID register
  // ==========================================================================

  task apb_id();
    logic [31:0] value;
    fork
      watch_apb();
    join_none
    env.reset_engine();
    timed_read(REG_ID, READ_WAITS, value);
    $display("apb_id: ID %08h", value);
    expect_true(value[31:16] == 16'(ID_BLOCK_CODE), $sformatf("ID block code %04h", value[31:16]));
    expect_true(value[15:8] == 8'(ID_MAJOR), $sformatf("ID major version %0d", value[15:8]));
    expect_true(value[7:0] == 8'(ID_MINOR), $sformatf("ID minor version %0d", value[7:0]));

    // Read-only: a write completes without error and changes nothing
    timed_write(REG_ID, ~value, WRITE_WAITS);
    timed_read(REG_ID, READ_WAITS, value);
    expect_true(value == {16'(ID_BLOCK_CODE), 8'(ID_MAJOR), 8'(ID_MINOR)}, "ID unchanged by a write");

    // The value holds with the engine running
    begin_test(60);
    traffic.gap_max_ns = 4;
    for (int i = 0; i < 200; i++) traffic.random_message();
    env.apb.read(REG_ID, value);
    expect_true(value == {16'(ID_BLOCK_CODE), 8'(ID_MAJOR), 8'(ID_MINOR)}, "ID while running");
    traffic.heartbeats_all();
    wait_sent();
    finish_check("apb_id");
  endtask

  virtual task run(string name);
    case (name)
      "apb_timing": apb_timing();
      "apb_id":     apb_id();
      default:      super.run(name);
    endcase
  endtask
endclass
