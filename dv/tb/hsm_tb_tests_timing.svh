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

  // Last transfer seen on the pins
  int last_waits;
  int transfers;
  int pending_waits;

  function new(hsm_tb_env env, bit [63:0] seed);
    super.new(env, seed);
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

    // A read of the instrument table while messages flow waits at least
    // as long as a stopped one
    for (int i = 0; i < 64; i += 9) begin
      logic [31:0] unused;
      traffic.random_add(port, traffic.pick_session(port));
      env.apb.write(REG_INSTR_INDEX, i);
      env.apb.write(REG_INSTR_CMD, 1);
      expect_true(last_waits >= INSTR_WAITS, "INSTR_CMD read while running waits 2 or more");
      env.apb.read(REG_INSTR_BASE, unused);
    end
    traffic.heartbeats_all();
    wait_sent();

    $display("apb_timing: %0d transfers, %0d session accesses under traffic, %0d held off, most %0d cycles",
             transfers, accesses, held_count, held_most);
    expect_true(accesses > 0, "session accesses ran under traffic");
    expect_true(held_count > 0, "a session access was held off by traffic");
    finish_check("apb_timing");
  endtask

  virtual task run(string name);
    case (name)
      "apb_timing": apb_timing();
      default:      super.run(name);
    endcase
  endtask
endclass
