// ============================================================================
// tb_csr.sv : register block unit test against a register model
// ============================================================================

module tb_csr
  import hsm_pkg::*;
#(
    parameter int NUM_LANES  = 4,
    parameter int LANE_SLOTS = FULL_LANE_SLOTS
);

  localparam int SESS_TABLE_W = SESSION_ENTRY_W + 3;
  localparam int INSTR_TABLE_W = INSTR_ENTRY_W + 1;
  localparam int WATCHDOG_CYCLES = 2000;
  localparam int NUM_COUNTERS = 13;
  localparam int PORT_KINDS = 4;
  localparam int LANE_KINDS = 4;
  localparam int PORT_GROUP = 'h200;
  localparam int LANE_GROUP = 'h400;

  logic clk = 1'b0;
  logic rst_n = 1'b0;

  always #1 clk = !clk;

  // ==========================================================================
  // Interfaces and design
  // ==========================================================================

  hsm_apb_if apb ();
  hsm_cfg_if cfg ();
  hsm_stat_if stat ();
  hsm_table_if #(
      .ADDR_W(LOCAL_SESSION_W),
      .DATA_W(SESS_TABLE_W)
  ) session_tables[NUM_PORTS] ();
  hsm_table_if #(
      .ADDR_W(INSTR_W),
      .DATA_W(INSTR_TABLE_W)
  ) instr_table ();

  hsm_csr #(
      .NUM_LANES (NUM_LANES),
      .LANE_SLOTS(LANE_SLOTS)
  ) u_dut (
      .clk           (clk),
      .rst_n         (rst_n),
      .apb           (apb),
      .cfg           (cfg),
      .session_tables(session_tables),
      .instr_table   (instr_table),
      .stat          (stat)
  );

  // ==========================================================================
  // Register map, as software sees it
  // ==========================================================================

  typedef enum {
    RW,
    RO,
    WO
  } access_e;

  typedef struct {
    string           name;
    int              addr;
    access_e access;
    logic [31:0]     mask;
    logic [31:0]     reset;
  } reg_t;

  reg_t regs[$];

  function automatic void add_reg(string name, int addr, access_e access, logic [31:0] mask,
                                  logic [31:0] reset);
    reg_t r;
    r.name   = name;
    r.addr   = addr;
    r.access = access;
    r.mask   = mask;
    r.reset  = reset;
    regs.push_back(r);
  endfunction

  // Block code 0x4853, version 1.1
  localparam logic [31:0] ID_EXPECTED = {16'h4853, 8'd1, 8'd1};

  initial begin
    add_reg("ID", 'h000, RO, 32'hFFFF_FFFF, ID_EXPECTED);
    add_reg("CTRL", 'h004, RW, 32'h1, 0);
    add_reg("STATUS", 'h008, RO, 32'h7, 0);
    add_reg("PORT_ENABLE", 'h00C, RW, 32'hFFFF, 0);
    add_reg("LANE_ENABLE", 'h010, RW, 32'((1 << NUM_LANES) - 1), 0);
    add_reg("HOLD_WINDOW", 'h014, RW, 32'h1FFF, 0);
    add_reg("MAX_QUANTITY", 'h018, RW, 32'hFFFF, 32'hFFFF);
    add_reg("ACTIVITY", 'h01C, RW, 32'h7, 32'h7);
    add_reg("SEQ_BASE_LO", 'h020, RW, 32'hFFFF_FFFF, 0);
    add_reg("SEQ_BASE_HI", 'h024, RW, 32'hFFFF_FFFF, 0);
    add_reg("NEXT_SEQ_LO", 'h028, RO, 32'hFFFF_FFFF, 0);
    add_reg("NEXT_SEQ_HI", 'h02C, RO, 32'hFFFF_FFFF, 0);
    add_reg("JRN_BASE_LO", 'h030, RW, 32'hFFFF_F000, 0);
    add_reg("JRN_BASE_HI", 'h034, RW, 32'hFFFF, 0);
    add_reg("JRN_PAGES_LOG2", 'h038, RW, 32'h1F, 0);
    add_reg("JRN_IDLE_FLUSH", 'h03C, RW, 32'hFFFF, 64);
    add_reg("JRN_COMMIT_LO", 'h040, RO, 32'hFFFF_FFFF, 0);
    add_reg("JRN_COMMIT_HI", 'h044, RO, 32'hFFFF_FFFF, 0);
    add_reg("JRN_CONSUMER_LO", 'h048, RW, 32'hFFFF_FFFF, 0);
    add_reg("JRN_CONSUMER_HI", 'h04C, RW, 32'hFFFF_FFFF, 0);
    add_reg("JRN_STATUS", 'h050, RO, 32'hF1, 0);
    add_reg("JRN_RETRY", 'h054, WO, 32'h1, 0);
    add_reg("KILL_SESSION", 'h060, WO, 32'hFFF, 0);
    add_reg("SESS_INDEX", 'h080, RW, 32'hFFF, 0);
    add_reg("SESS_DATA0", 'h084, RW, 32'hFFFF_FFFF, 0);
    add_reg("SESS_DATA1", 'h088, RW, 32'hFFFF_FFFF, 0);
    add_reg("SESS_DATA2", 'h08C, RW, 32'hFFFF_FFFF, 0);
    add_reg("SESS_DATA3", 'h090, RW, 32'hFFFF_FFFF, 0);
    add_reg("SESS_FLAGS", 'h094, RW, 32'h7, 0);
    add_reg("SESS_CMD", 'h098, WO, 32'h3, 0);
    add_reg("INSTR_INDEX", 'h0A0, RW, 32'h3FF, 0);
    add_reg("INSTR_BASE", 'h0A4, RW, 32'hFFFF_FFFF, 0);
    add_reg("INSTR_REF", 'h0A8, RW, 32'hFFFF_FFFF, 0);
    add_reg("INSTR_INFO", 'h0AC, RW, 32'h3FFF, 0);
    add_reg("INSTR_CMD", 'h0B0, WO, 32'h3, 0);
    add_reg("INSTR_LEGS", 'h0B4, RW, 32'h03FF_03FF, 0);
    add_reg("INSTR_STATUS", 'h0B8, RO, 32'hF, 0);
    add_reg("MIRROR_CTRL", 'h0C0, RW, 32'h1F13, 32'h0800);
    add_reg("MIRROR_IDLE", 'h0C4, RW, 32'hFFFF, 64);
    add_reg("MIRROR_STATUS", 'h0C8, RO, 32'h3FF, 0);
    add_reg("MIRROR_FAIL_INTERVAL", 'h0CC, RO, 32'hFFFF_FFFF, 0);
    add_reg("MIRROR_FAIL_FIRST_LO", 'h0D0, RO, 32'hFFFF_FFFF, 0);
    add_reg("MIRROR_FAIL_FIRST_HI", 'h0D4, RO, 32'hFFFF_FFFF, 0);
    add_reg("MIRROR_FAIL_LAST_LO", 'h0D8, RO, 32'hFFFF_FFFF, 0);
    add_reg("MIRROR_FAIL_LAST_HI", 'h0DC, RO, 32'hFFFF_FFFF, 0);
    add_reg("MIRROR_LAST_COMPARED", 'h0E0, RO, 32'hFFFF_FFFF, 0);
    for (int c = 0; c < NUM_COUNTERS; c++) begin
      add_reg($sformatf("COUNTER%0d_LO", c), 'h100 + 8 * c, RO, 32'hFFFF_FFFF, 0);
      add_reg($sformatf("COUNTER%0d_HI", c), 'h104 + 8 * c, RO, 32'hFFFF_FFFF, 0);
    end
    for (int p = 0; p < NUM_PORTS; p++) begin
      for (int k = 0; k < PORT_KINDS; k++) begin
        add_reg($sformatf("PORT%0d_%0d_LO", p, k), port_addr(p, k), RO, 32'hFFFF_FFFF, 0);
        add_reg($sformatf("PORT%0d_%0d_HI", p, k), port_addr(p, k) + 4, RO, 32'hFFFF_FFFF, 0);
      end
    end
    for (int l = 0; l < MAX_LANES; l++) begin
      for (int k = 0; k < LANE_KINDS + 2; k++) begin
        add_reg($sformatf("LANE%0d_%0d_LO", l, k), lane_addr(l, k), RO, 32'hFFFF_FFFF,
                (k == LANE_KINDS + 1 && l < NUM_LANES) ? LANE_SLOTS : 0);
        add_reg($sformatf("LANE%0d_%0d_HI", l, k), lane_addr(l, k) + 4, RO, 32'hFFFF_FFFF, 0);
      end
    end
  end

  function automatic int port_addr(int port, int kind);
    return PORT_GROUP + 'h20 * port + 8 * kind;
  endfunction

  function automatic int lane_addr(int lane, int kind);
    return LANE_GROUP + 'h40 * lane + 8 * kind;
  endfunction

  function automatic int find_reg(int addr);
    foreach (regs[n]) if (regs[n].addr == addr) return n;
    return -1;
  endfunction

  // ==========================================================================
  // Test settings and bookkeeping
  // ==========================================================================

  string test_name;
  int    errors;
  int    cycle;
  int    last_progress;

  initial begin
    if (!$value$plusargs("TEST=%s", test_name)) test_name = "regs";
  end

  function automatic void fail(string text);
    $error("%s", text);
    errors++;
  endfunction

  // No transfer completes in a reset cycle, the first one after power-up
  // included, where the register behind PREADY still holds a random value
  int reset_accesses;

  always @(posedge clk) begin
    if (!rst_n) begin
      if (apb.pready !== 1'b0 || apb.pslverr !== 1'b0) begin
        fail($sformatf("PREADY %b PSLVERR %b in a reset cycle", apb.pready, apb.pslverr));
      end
      if (apb.psel && apb.penable) reset_accesses++;
    end
  end

  always @(posedge clk) begin
    cycle++;
    if (cycle - last_progress > WATCHDOG_CYCLES) begin
      $error("watchdog: no APB progress since cycle %0d", last_progress);
      $display("TEST FAILED");
      $finish;
    end
  end

  // ==========================================================================
  // Status inputs and counter events
  // ==========================================================================

  logic [   NUM_PORTS-1:0] kill_ack;
  int                      event_percent;
  logic [            63:0] model_count   [NUM_COUNTERS];
  logic [            63:0] preload_value [NUM_COUNTERS];
  logic [NUM_COUNTERS-1:0] preload_mask;
  event                    preload_now;

  // Counter preload, for wraps that real traffic would take 2^32 events to
  // reach. The prepared increment of the high half is loaded with it.
  for (genvar c = 0; c < NUM_COUNTERS; c++) begin : g_preload
    always @(preload_now) begin
      if (preload_mask[c]) begin
        u_dut.u_counters.g_counter[c].u_count.low = preload_value[c][31:0];
        u_dut.u_counters.g_counter[c].u_count.high = preload_value[c][63:32];
        u_dut.u_counters.g_counter[c].u_count.high_plus_one = preload_value[c][63:32] + 1;
      end
    end
  end

  task automatic preload(logic [NUM_COUNTERS-1:0] mask);
    preload_mask = mask;
    ->preload_now;
    #0;
    foreach (model_count[c]) if (mask[c]) model_count[c] = preload_value[c];
  endtask
  logic [63:0] snapshot_count    [NUM_COUNTERS];
  logic [63:0] snapshot_next_seq;
  logic [63:0] snapshot_commit;
  int          load_pulses;

  // Port and lane counters. A read takes its value in its wait state, so
  // it sees the events of the cycles before its setup cycle.
  logic [63:0] model_port        [   NUM_PORTS] [PORT_KINDS];
  logic [63:0] model_lane        [   MAX_LANES] [LANE_KINDS];
  bit          port_events_q     [   NUM_PORTS] [PORT_KINDS];
  bit          lane_events_q     [   MAX_LANES] [LANE_KINDS];
  logic [63:0] snapshot_port     [   NUM_PORTS] [PORT_KINDS];
  logic [63:0] snapshot_lane     [   MAX_LANES] [LANE_KINDS];
  logic [15:0] resting_at_setup  [   MAX_LANES];
  logic [15:0] snapshot_resting  [   MAX_LANES];
  bit          group_due;
  int          resting_percent;

  // The one live latched high half, by the address of its low half
  int          latch_addr;
  logic [31:0] latch_high;
  int          retry_pulses;
  logic [63:0] load_value;
  int          consumer_pulses;
  logic [63:0] consumer_at_pulse;
  int          detach_pulses;
  logic [ 4:0] mirror_strobes;
  int          failover_pulses;
  logic [ 1:0] mode_at_pulse;

  initial begin
    cfg.kill_ack        = '0;
    cfg.port_idle       = '1;
    cfg.next_seq        = '0;
    cfg.seq_idle        = 1'b1;
    cfg.jrn_committed   = '0;
    cfg.jrn_error       = 1'b0;
    cfg.jrn_failed      = '0;
    cfg.jrn_idle        = 1'b1;
    cfg.router_idle     = 1'b1;
    cfg.merger_idle     = 1'b1;
    mirror_status_idle();
    stat.released       = 1'b0;
    stat.late           = 1'b0;
    stat.late_port      = '0;
    stat.stall_journal  = 1'b0;
    stat.stall_router   = 1'b0;
    stat.report         = 1'b0;
    stat.reject         = 1'b0;
    stat.reject_reason  = '0;
    stat.fill           = 1'b0;
    stat.md_update      = 1'b0;
    stat.port_accepted  = '0;
    stat.port_rejected  = '0;
    stat.port_throttled = '0;
    stat.lane_add       = '0;
    stat.lane_cancel    = '0;
    stat.lane_fill      = '0;
    stat.lane_uncross   = '0;
    stat.lane_resting   = '0;
    stat.mir_record     = 1'b0;
    stat.mir_discard    = 1'b0;
    stat.mir_interval   = 1'b0;
    stat.mir_compared   = 1'b0;
    stat.mir_dropped    = 1'b0;
    event_percent       = 0;
    resting_percent     = 0;
    latch_addr          = -1;
    group_due           = 0;
    foreach (model_port[p, k]) model_port[p][k] = '0;
    foreach (model_lane[l, k]) model_lane[l][k] = '0;
    foreach (port_events_q[p, k]) port_events_q[p][k] = 0;
    foreach (lane_events_q[l, k]) lane_events_q[l][k] = 0;
    load_pulses     = 0;
    retry_pulses    = 0;
    detach_pulses   = 0;
    mirror_strobes  = '0;
    failover_pulses = 0;
    consumer_pulses = 0;
    for (int c = 0; c < NUM_COUNTERS; c++) model_count[c] = '0;
  end

  always @(negedge clk) begin
    stat.released       <= 1'b0;
    stat.late           <= 1'b0;
    stat.stall_journal  <= 1'b0;
    stat.stall_router   <= 1'b0;
    stat.report         <= 1'b0;
    stat.reject         <= 1'b0;
    stat.fill           <= 1'b0;
    stat.md_update      <= 1'b0;
    stat.port_accepted  <= '0;
    stat.port_rejected  <= '0;
    stat.port_throttled <= '0;
    stat.lane_add       <= '0;
    stat.lane_cancel    <= '0;
    stat.lane_fill      <= '0;
    stat.lane_uncross   <= '0;
    stat.mir_record     <= mirror_strobes[0];
    stat.mir_interval   <= mirror_strobes[1];
    stat.mir_compared   <= mirror_strobes[2];
    stat.mir_discard    <= mirror_strobes[3];
    stat.mir_dropped    <= mirror_strobes[4];
    if (event_percent != 0) begin
      for (int p = 0; p < NUM_PORTS; p++) begin
        stat.port_accepted[p]  <= $urandom_range(0, 99) < event_percent;
        stat.port_rejected[p]  <= $urandom_range(0, 99) < event_percent;
        stat.port_throttled[p] <= $urandom_range(0, 99) < event_percent;
      end
      for (int l = 0; l < MAX_LANES; l++) begin
        stat.lane_add[l]     <= $urandom_range(0, 99) < event_percent;
        stat.lane_cancel[l]  <= $urandom_range(0, 99) < event_percent;
        stat.lane_fill[l]    <= $urandom_range(0, 99) < event_percent;
        stat.lane_uncross[l] <= $urandom_range(0, 99) < event_percent;
      end
      stat.released <= $urandom_range(0, 99) < event_percent;
      stat.late <= $urandom_range(0, 99) < event_percent;
      stat.stall_journal <= $urandom_range(0, 99) < event_percent;
      stat.stall_router <= $urandom_range(0, 99) < event_percent;
      stat.report <= $urandom_range(0, 99) < event_percent;
      stat.reject <= $urandom_range(0, 99) < event_percent;
      stat.fill <= $urandom_range(0, 99) < event_percent;
      stat.md_update <= $urandom_range(0, 99) < event_percent;
      stat.mir_record <= $urandom_range(0, 99) < event_percent;
      stat.mir_discard <= $urandom_range(0, 99) < event_percent;
      stat.mir_interval <= $urandom_range(0, 99) < event_percent;
      stat.mir_compared <= $urandom_range(0, 99) < event_percent;
      stat.mir_dropped <= $urandom_range(0, 99) < event_percent;
      stat.late_port <= 4'($urandom);
      stat.reject_reason <= 5'($urandom);
      cfg.next_seq <= cfg.next_seq + 64'($urandom_range(
          0, 1
      )) + (64'($urandom_range(
          0, 99
      ) == 0) << 32);
      cfg.jrn_committed <= cfg.jrn_committed + 64'($urandom_range(
          0, 1
      )) + (64'($urandom_range(
          0, 99
      ) == 0) << 32);
    end
    for (int l = 0; l < MAX_LANES; l++) begin
      if ($urandom_range(0, 99) < resting_percent) begin
        stat.lane_resting[l] <= 16'($urandom_range(0, LANE_SLOTS));
      end
    end
  end

  // Counter model, sampled where the design samples: the design registers
  // each event before counting it and picks a read value in the wait state,
  // so a read with its setup phase in cycle s sees the events before s
  logic [NUM_COUNTERS-1:0] events_q;

  always @(posedge clk) begin
    logic [NUM_COUNTERS-1:0] events;
    events = events_q;
    events_q = {
      stat.mir_dropped,
      stat.mir_discard,
      stat.mir_compared,
      stat.mir_interval,
      stat.mir_record,
      stat.md_update,
      stat.fill,
      stat.reject,
      stat.report,
      stat.stall_router,
      stat.stall_journal,
      stat.late,
      stat.released
    };
    if (group_due) begin
      for (int c = 0; c < NUM_COUNTERS; c++) snapshot_count[c] = model_count[c];
      snapshot_next_seq = cfg.next_seq;
      snapshot_commit   = cfg.jrn_committed;
      snapshot_port     = model_port;
      snapshot_lane     = model_lane;
      snapshot_resting  = resting_at_setup;
    end
    group_due = apb.psel && !apb.penable && !apb.pwrite;
    if (group_due) begin
      foreach (resting_at_setup[l]) resting_at_setup[l] = stat.lane_resting[l];
    end
    if (!rst_n) begin
      events_q = '0;
      for (int c = 0; c < NUM_COUNTERS; c++) model_count[c] = '0;
      foreach (model_port[p, k]) model_port[p][k] = '0;
      foreach (model_lane[l, k]) model_lane[l][k] = '0;
      foreach (port_events_q[p, k]) port_events_q[p][k] = 0;
      foreach (lane_events_q[l, k]) lane_events_q[l][k] = 0;
      latch_addr = -1;
    end else begin
      for (int c = 0; c < NUM_COUNTERS; c++) if (events[c]) model_count[c]++;
      foreach (model_port[p, k]) if (port_events_q[p][k]) model_port[p][k]++;
      foreach (model_lane[l, k]) if (lane_events_q[l][k] && l < NUM_LANES) model_lane[l][k]++;
      for (int p = 0; p < NUM_PORTS; p++) begin
        port_events_q[p][0] = stat.port_accepted[p];
        port_events_q[p][1] = stat.port_rejected[p];
        port_events_q[p][2] = stat.port_throttled[p];
        port_events_q[p][3] = stat.late && (stat.late_port == PORT_W'(p));
      end
      for (int l = 0; l < MAX_LANES; l++) begin
        lane_events_q[l][0] = stat.lane_add[l];
        lane_events_q[l][1] = stat.lane_cancel[l];
        lane_events_q[l][2] = stat.lane_fill[l];
        lane_events_q[l][3] = stat.lane_uncross[l];
      end
    end
    if (rst_n && cfg.seq_base_load) begin
      load_pulses++;
      load_value = cfg.seq_base;
    end
    if (rst_n && cfg.jrn_retry) retry_pulses++;
    if (rst_n && cfg.mir_detach) begin
      detach_pulses++;
      mode_at_pulse = cfg.mir_mode;
    end
    if (rst_n && cfg.mir_failover) begin
      failover_pulses++;
      mode_at_pulse = cfg.mir_mode;
    end
    if (rst_n && cfg.jrn_consumer_load && (cfg.journal_enable || !cfg.jrn_idle)) begin
      consumer_pulses++;
      consumer_at_pulse = cfg.jrn_consumer;
    end
  end

  // ==========================================================================
  // Table responders with random acknowledge delay
  // ==========================================================================

  logic [ SESS_TABLE_W-1:0] session_memory [NUM_PORTS][int];
  logic [INSTR_TABLE_W-1:0] instr_memory   [int];
  logic [              3:0] instr_outcome;
  int                       min_delay;
  int                       max_delay;
  int                       table_accesses;

  initial begin
    min_delay     = 0;
    max_delay     = 7;
    instr_outcome = TBL_OK;
  end

  for (genvar p = 0; p < NUM_PORTS; p++) begin : g_session
    int delay;
    initial begin
      session_tables[p].ack   = 1'b0;
      session_tables[p].rdata = '0;
      delay                   = -1;
    end
    always @(negedge clk) begin
      session_tables[p].ack <= 1'b0;
      if (!rst_n) begin
        delay = -1;
      end else if (session_tables[p].req && !session_tables[p].ack) begin
        if (delay < 0) delay = $urandom_range(min_delay, max_delay);
        if (delay == 0) begin
          session_tables[p].ack <= 1'b1;
          if (session_tables[p].write) begin
            session_memory[p][session_tables[p].addr] = session_tables[p].wdata;
          end else begin
            if (!session_memory[p].exists(session_tables[p].addr)) begin
              session_memory[p][session_tables[p].addr] = {
                $urandom, $urandom, $urandom, $urandom, $urandom
              };
            end
            session_tables[p].rdata <= session_memory[p][session_tables[p].addr];
          end
          table_accesses++;
          delay = -1;
        end else begin
          delay--;
        end
      end
    end
  end

  // The outcome of a write is valid with its acknowledge only, so it is
  // random in every other cycle. A write with an outcome other than OK
  // leaves the table as it was.
  int instr_delay;
  initial begin
    instr_table.ack   = 1'b0;
    instr_table.rdata = '0;
    cfg.instr_status  = '0;
    instr_delay       = -1;
  end

  always @(negedge clk) begin
    instr_table.ack  <= 1'b0;
    cfg.instr_status <= 4'($urandom);
    if (!rst_n) begin
      instr_delay = -1;
    end else if (instr_table.req && !instr_table.ack) begin
      if (instr_delay < 0) instr_delay = $urandom_range(min_delay, max_delay);
      if (instr_delay == 0) begin
        instr_table.ack <= 1'b1;
        if (instr_table.write) begin
          cfg.instr_status <= instr_outcome;
          if (instr_outcome == TBL_OK) instr_memory[instr_table.addr] = instr_table.wdata;
        end else begin
          if (!instr_memory.exists(instr_table.addr)) begin
            instr_memory[instr_table.addr] = {$urandom, $urandom, $urandom, $urandom};
          end
          instr_table.rdata <= instr_memory[instr_table.addr];
        end
        table_accesses++;
        instr_delay = -1;
      end else begin
        instr_delay--;
      end
    end
  end

  // Kill acknowledge, some cycles after a request
  always @(negedge clk) begin
    for (int p = 0; p < NUM_PORTS; p++) begin
      cfg.kill_ack[p] <= rst_n && cfg.kill_req[p] && kill_ack[p] && ($urandom_range(0, 3) == 0);
    end
  end

  // ==========================================================================
  // APB requester
  // ==========================================================================

  int last_wait;

  initial begin
    apb.psel    = 1'b0;
    apb.penable = 1'b0;
    apb.pwrite  = 1'b0;
    apb.paddr   = '0;
    apb.pwdata  = '0;
    apb.pstrb   = '0;
    apb.pprot   = '0;
    kill_ack    = '1;
  end

  task automatic apb_access(input logic write, input int addr, input logic [31:0] wdata,
                            input logic [3:0] strb, output logic [31:0] rdata, output logic error);
    apb.psel    = 1'b1;
    apb.penable = 1'b0;
    apb.pwrite  = write;
    apb.paddr   = APB_ADDR_W'(addr);
    apb.pwdata  = write ? wdata : 32'($urandom);
    apb.pstrb   = write ? strb : 4'd0;
    apb.pprot   = 3'($urandom);
    @(negedge clk);
    apb.penable = 1'b1;
    last_wait   = 0;
    @(posedge clk);
    while (!apb.pready) begin
      last_wait++;
      @(posedge clk);
    end
    rdata = apb.prdata;
    error = apb.pslverr;
    last_progress = cycle;
    @(negedge clk);
    apb.psel    = 1'b0;
    apb.penable = 1'b0;
  endtask

  task automatic write_reg(int addr, logic [31:0] data, logic expect_error = 1'b0,
                           logic [3:0] strb = 4'hF);
    logic [31:0] rdata;
    logic        error;
    apb_access(1'b1, addr, data, strb, rdata, error);
    if (error !== expect_error) begin
      fail($sformatf("write %03h: PSLVERR %b, expected %b", addr, error, expect_error));
    end
    if (!(addr inside {'h098, 'h0B0}) && last_wait != wait_states(addr)) begin
      fail($sformatf("write %03h took %0d wait states", addr, last_wait));
    end
  endtask

  // Writes to the counter groups and above take exactly one wait state
  function automatic int wait_states(int addr);
    return (addr >= PORT_GROUP) ? 1 : 0;
  endfunction

  task automatic read_reg(int addr, output logic [31:0] data, input logic expect_error = 1'b0);
    logic error;
    apb_access(1'b0, addr, '0, '0, data, error);
    if (error !== expect_error) begin
      fail($sformatf("read %03h: PSLVERR %b, expected %b", addr, error, expect_error));
    end
    if (last_wait != 1) fail($sformatf("read %03h took %0d wait states", addr, last_wait));
  endtask

  task automatic expect_reg(int addr, logic [31:0] want);
    logic [31:0] data;
    read_reg(addr, data);
    if (data !== want) fail($sformatf("read %03h gave %08h, expected %08h", addr, data, want));
  endtask

  // Idle for a random number of cycles, sometimes none
  task automatic gap();
    repeat ($urandom_range(0, 2)) @(negedge clk);
  endtask

  // ==========================================================================
  // Register model
  // ==========================================================================

  logic [31:0] shadow[int];
  logic [63:0] model_consumer;

  function automatic void model_reset();
    shadow.delete();
    foreach (regs[n]) shadow[regs[n].addr] = regs[n].reset;
    model_consumer = '0;
  endfunction

  function automatic logic model_stopped();
    return !shadow['h004][0] && cfg.seq_idle && cfg.router_idle && cfg.merger_idle &&
        (&cfg.port_idle) && cfg.mir_idle_state && cfg.digest_idle;
  endfunction

  function automatic logic [31:0] strobe_mask(logic [3:0] strb);
    return {{8{strb[3]}}, {8{strb[2]}}, {8{strb[1]}}, {8{strb[0]}}};
  endfunction

  task automatic check_outputs();
    logic [63:0] want_base;
    want_base = {shadow['h034][15:0], shadow['h030][31:12], 12'd0};
    if (cfg.run !== shadow['h004][0]) fail("cfg.run differs");
    if (cfg.port_enable !== shadow['h00C][15:0]) fail("cfg.port_enable differs");
    if (cfg.lane_enable !== shadow['h010][3:0]) fail("cfg.lane_enable differs");
    if (cfg.hold_window !== shadow['h014][12:0]) fail("cfg.hold_window differs");
    if (cfg.max_quantity !== shadow['h018][15:0]) fail("cfg.max_quantity differs");
    if (cfg.seq_base !== {shadow['h024], shadow['h020]}) fail("cfg.seq_base differs");
    if (cfg.jrn_base !== want_base[47:0]) fail("cfg.jrn_base differs");
    if (cfg.jrn_pages_log2 !== shadow['h038][4:0]) fail("cfg.jrn_pages_log2 differs");
    if (cfg.jrn_idle_flush !== shadow['h03C][15:0]) fail("cfg.jrn_idle_flush differs");
    if (cfg.jrn_consumer !== model_consumer) fail("cfg.jrn_consumer differs");
    if ({cfg.md_enable, cfg.report_enable, cfg.journal_enable} !== shadow['h01C][2:0]) begin
      fail("activity enables differ");
    end
    if (cfg.mir_mode !== shadow['h0C0][1:0]) fail("cfg.mir_mode differs");
    if (cfg.mir_quiet !== shadow['h0C0][4]) fail("cfg.mir_quiet differs");
    if (cfg.mir_interval !== shadow['h0C0][12:8]) fail("cfg.mir_interval differs");
    if (cfg.mir_idle !== shadow['h0C4][15:0]) fail("cfg.mir_idle differs");
  endtask

  // Expected read of a register from the model and the status inputs
  function automatic logic [31:0] model_read(int addr);
    case (addr)
      'h008: return {29'd0, cfg.jrn_idle, cfg.jrn_error, model_stopped()};
      'h028: return cfg.next_seq[31:0];
      'h02C: return cfg.next_seq[63:32];
      'h040: return cfg.jrn_committed[31:0];
      'h044: return cfg.jrn_committed[63:32];
      'h04C: return model_consumer[63:32];
      'h050: return {24'd0, cfg.jrn_failed, 3'd0, cfg.jrn_error};
      'h0C8: return mirror_status_expected();
      'h0CC: return cfg.mir_fail_interval;
      'h0D0: return cfg.mir_fail_first[31:0];
      'h0D4: return cfg.mir_fail_first[63:32];
      'h0D8: return cfg.mir_fail_last[31:0];
      'h0DC: return cfg.mir_fail_last[63:32];
      'h0E0: return cfg.mir_last_compared;
      'h054, 'h060, 'h098, 'h0B0: return '0;
      default: return shadow[addr];
    endcase
  endfunction

  task automatic model_write(int addr, logic [31:0] data, logic [3:0] strb);
    int n;
    n = find_reg(addr);
    if (addr inside {'h0C0, 'h0C4}) begin
      mirror_model_write(addr, data, strb);
    end else if (regs[n].access == RW) begin
      shadow[addr] = (shadow[addr] & ~(strobe_mask(strb) & regs[n].mask)) |
          (data & strobe_mask(strb) & regs[n].mask);
    end
    if (addr == 'h04C) model_consumer = {shadow['h04C], shadow['h048]};
  endtask

  // ==========================================================================
  // Mirror model
  // ==========================================================================

  typedef enum {
    TAKE_SETTING,
    TAKE_DETACH,
    TAKE_FAILOVER,
    TAKE_REFUSED
  } mirror_take_e;

  int mirror_taken[mirror_take_e];

  // Status inputs of a mirror that is off and idle
  task automatic mirror_status_idle();
    cfg.mir_started       = 1'b0;
    cfg.mir_in_flight     = 1'b0;
    cfg.mir_idle_state    = 1'b1;
    cfg.mir_link_error    = 1'b0;
    cfg.mir_link_cause    = '0;
    cfg.digest_idle       = 1'b1;
    cfg.mir_held          = 1'b0;
    cfg.mir_mismatch      = '0;
    cfg.mir_fail_interval = '0;
    cfg.mir_fail_first    = '0;
    cfg.mir_fail_last     = '0;
    cfg.mir_compared_any  = 1'b0;
    cfg.mir_last_compared = '0;
  endtask

  // MIRROR_STATUS, field by field
  function automatic logic [31:0] mirror_status_expected();
    logic [31:0] value;
    value      = '0;
    value[0]   = cfg.mir_link_error;
    value[3:1] = cfg.mir_link_cause;
    value[4]   = cfg.mir_mismatch[0];
    value[5]   = cfg.mir_mismatch[1];
    value[6]   = cfg.mir_compared_any;
    value[7]   = cfg.mir_in_flight;
    value[8]   = cfg.mir_held;
    value[9]   = cfg.mir_started;
    return value;
  endfunction

  // Register contents after a write with strobes, if it is taken
  function automatic logic [31:0] written_value(int addr, logic [31:0] data, logic [3:0] strb);
    return ((shadow[addr] & ~strobe_mask(strb)) | (data & strobe_mask(strb))) &
        regs[find_reg(addr)].mask;
  endfunction

  // Rule that takes a MIRROR_CTRL write of this value, or its refusal
  function automatic mirror_take_e mirror_rule(logic [31:0] value);
    logic [1:0] mode;
    logic [1:0] mode_new;
    int         interval;
    mode     = shadow['h0C0][1:0];
    mode_new = value[1:0];
    interval = int'(value[12:8]);
    if (mode == MIR_PRIMARY && mode_new == MIR_OFF) return TAKE_DETACH;
    if (mode == MIR_STANDBY && mode_new inside {MIR_PRIMARY, MIR_OFF}) begin
      return (!shadow['h004][0] && !cfg.mir_in_flight) ? TAKE_FAILOVER : TAKE_REFUSED;
    end
    if (!model_stopped() || mode_new == 2'd3 || interval < 2 || interval > 16) begin
      return TAKE_REFUSED;
    end
    if (mode_new == mode || (mode == MIR_OFF && !cfg.mir_started)) return TAKE_SETTING;
    return TAKE_REFUSED;
  endfunction

  function automatic logic model_refuses(int addr, logic [31:0] data, logic [3:0] strb);
    case (addr)
      'h0C0: return mirror_rule(written_value(addr, data, strb)) == TAKE_REFUSED;
      'h0C4: return !model_stopped() || written_value(addr, data, strb) < 3;
      'h060: return shadow['h0C0][1:0] == MIR_STANDBY;
      default: return 1'b0;
    endcase
  endfunction

  task automatic mirror_model_write(int addr, logic [31:0] data, logic [3:0] strb);
    logic [31:0] value;
    value = written_value(addr, data, strb);
    if (addr == 'h0C4) begin
      if (!model_refuses(addr, data, strb)) shadow[addr] = value;
    end else begin
      case (mirror_rule(value))
        TAKE_SETTING: shadow[addr] = value;
        TAKE_DETACH: shadow[addr][1:0] = MIR_OFF;
        TAKE_FAILOVER: begin
          shadow[addr][1:0] = value[1:0];
          shadow[addr][4]   = 1'b0;
        end
        default: ;
      endcase
    end
  endtask

  // A mirror register write checked for PSLVERR, pulses, outputs and
  // read-back
  task automatic mirror_write(int addr, logic [31:0] data, logic [3:0] strb = 4'hF);
    mirror_take_e rule;
    int           detach_then;
    int           failover_then;
    rule = TAKE_SETTING;
    if (addr == 'h0C0) rule = mirror_rule(written_value(addr, data, strb));
    else if (model_refuses(addr, data, strb)) rule = TAKE_REFUSED;
    detach_then   = detach_pulses;
    failover_then = failover_pulses;
    write_reg(addr, data, rule == TAKE_REFUSED, strb);
    model_write(addr, data, strb);
    @(negedge clk);
    if (detach_pulses - detach_then != int'(rule == TAKE_DETACH)) begin
      fail($sformatf("write %03h of %08h: %0d detach pulses", addr, data,
                     detach_pulses - detach_then));
    end
    if (failover_pulses - failover_then != int'(rule == TAKE_FAILOVER)) begin
      fail($sformatf("write %03h of %08h: %0d failover pulses", addr, data,
                     failover_pulses - failover_then));
    end
    if (rule inside {TAKE_DETACH, TAKE_FAILOVER} && mode_at_pulse !== shadow['h0C0][1:0]) begin
      fail($sformatf("mode %0d at the pulse, expected %0d", mode_at_pulse, shadow['h0C0][1:0]));
    end
    check_outputs();
    expect_reg(addr, shadow[addr]);
    if (addr == 'h0C0) mirror_taken[rule]++;
  endtask

  // A directed case: the outcome the test states must also be the model's
  task automatic mirror_case(string name, int addr, logic [31:0] data, logic refused,
                             logic [3:0] strb = 4'hF);
    if (model_refuses(addr, data, strb) !== refused) begin
      fail($sformatf("%s: model gives refused %b", name, model_refuses(addr, data, strb)));
    end
    mirror_write(addr, data, strb);
  endtask

  function automatic logic [31:0] mirror_ctrl(int mode, bit quiet, int interval);
    return {19'd0, 5'(interval), 3'd0, quiet, 2'd0, 2'(mode)};
  endfunction

  // Stopped, or running with every unit busy
  task automatic set_run(bit run);
    write_reg('h004, 32'(run));
    model_write('h004, 32'(run), 4'hF);
  endtask

  task automatic set_busy(bit busy);
    cfg.seq_idle       = !busy;
    cfg.router_idle    = !busy;
    cfg.merger_idle    = !busy;
    cfg.mir_idle_state = !busy;
    cfg.digest_idle    = !busy;
  endtask

  // A kill write, refused by a standby, and its request if taken
  task automatic write_kill(logic [11:0] session);
    logic refused;
    refused  = model_refuses('h060, 32'(session), 4'hF);
    kill_ack = '0;
    write_reg('h060, {20'($urandom), session}, refused);
    @(negedge clk);
    if (refused && cfg.kill_req !== '0) fail("refused kill raised a request");
    if (!refused && (cfg.kill_req !== (16'd1 << session[11:8]) || cfg.kill_session !== session))
    begin
      fail($sformatf("kill request %04h for session %03h", cfg.kill_req, session));
    end
    kill_ack = '1;
    while (cfg.kill_req != '0) @(negedge clk);
  endtask

  // ==========================================================================
  // Tests
  // ==========================================================================

  task automatic check_all_reads();
    foreach (regs[n]) begin
      if (regs[n].addr < 'h100 && !(regs[n].addr inside {'h028, 'h02C, 'h040, 'h044})) begin
        expect_reg(regs[n].addr, model_read(regs[n].addr));
      end
    end
  endtask

  task automatic test_regs();
    logic [31:0] data;
    int          pulses;
    int          consumer_seen;
    logic        consumer_held;

    // Reset values, read twice so no read disturbs another
    model_reset();
    for (int pass = 0; pass < 2; pass++) begin
      foreach (regs[n]) expect_reg(regs[n].addr, model_read(regs[n].addr));
    end
    check_outputs();

    // Random writes of every writable register with random strobes
    for (int round = 0; round < 400; round++) begin
      int          n;
      logic [31:0] value;
      logic [ 3:0] strb;
      n     = $urandom_range(0, regs.size() - 1);
      value = $urandom;
      strb  = ($urandom_range(0, 3) == 0) ? 4'($urandom) : 4'hF;
      if (regs[n].name inside {"SESS_CMD", "INSTR_CMD", "KILL_SESSION", "CTRL", "SEQ_BASE_HI"}) begin
        continue;
      end
      if (regs[n].name inside {"MIRROR_CTRL", "MIRROR_IDLE"}) begin
        mirror_write(regs[n].addr, value, strb);
        gap();
        continue;
      end
      pulses = retry_pulses;
      consumer_seen = consumer_pulses;
      consumer_held = cfg.jrn_consumer_load;
      write_reg(regs[n].addr, value, 1'b0, strb);
      model_write(regs[n].addr, value, strb);
      @(negedge clk);
      if (regs[n].name == "JRN_RETRY") begin
        if ((retry_pulses - pulses) != int'(value[0] && strb[0])) fail("jrn_retry pulse count");
      end else if (retry_pulses != pulses) begin
        fail("jrn_retry pulse without a retry write");
      end

      // A JRN_CONSUMER_HI write raises the load with the new value. The
      // journal takes it once, in a cycle in which its clock runs, and until
      // then it is held.
      if (regs[n].name == "JRN_CONSUMER_HI") begin
        if (consumer_pulses - consumer_seen == 1) begin
          if (consumer_at_pulse !== model_consumer) fail("jrn_consumer when the load is taken");
        end else if (consumer_pulses != consumer_seen || !cfg.jrn_consumer_load ||
                     cfg.journal_enable || !cfg.jrn_idle) begin
          fail("jrn_consumer_load neither taken once nor held");
        end
      end else if (consumer_pulses - consumer_seen > int'(consumer_held)) begin
        fail("jrn_consumer_load taken without a JRN_CONSUMER_HI write");
      end
      check_outputs();
      if (regs[n].access != WO) expect_reg(regs[n].addr, model_read(regs[n].addr));
      gap();
    end
    check_all_reads();

    // Back to OFF, by detach or failover where the mode asks for it
    mirror_write('h0C0, 32'h0000_0800);
    if (shadow['h0C0][1:0] != MIR_OFF) fail("mirror mode not back to OFF");

    // Consumer write while the journal sleeps: the load is held, and taken
    // once when the journal enable is set again
    for (int round = 0; round < 4; round++) begin
      cfg.jrn_idle = 1'b1;
      data = shadow['h01C] & 32'h6;
      write_reg('h01C, data);
      model_write('h01C, data, 4'hF);
      data = $urandom;
      write_reg('h048, data);
      model_write('h048, data, 4'hF);
      consumer_seen = consumer_pulses;
      data = $urandom;
      write_reg('h04C, data);
      model_write('h04C, data, 4'hF);
      repeat (5 + round) begin
        @(negedge clk);
        if (!cfg.jrn_consumer_load) fail("jrn_consumer_load dropped while the journal sleeps");
      end
      if (consumer_pulses != consumer_seen) begin
        fail("jrn_consumer_load taken while the journal sleeps");
      end

      // Odd rounds wake the journal by its enable, even rounds by a record
      if (round[0]) begin
        data = shadow['h01C] | 32'h1;
        write_reg('h01C, data);
        model_write('h01C, data, 4'hF);
      end else begin
        cfg.jrn_idle = 1'b0;
      end
      repeat (3) @(negedge clk);
      if (consumer_pulses - consumer_seen != 1) begin
        fail($sformatf(
             "jrn_consumer_load taken %0d times after the wake", consumer_pulses - consumer_seen));
      end else if (consumer_at_pulse !== model_consumer) begin
        fail("jrn_consumer when the load is taken");
      end
      if (cfg.jrn_consumer_load) fail("jrn_consumer_load held after the wake");
      cfg.jrn_idle = 1'b1;
      check_outputs();
    end

    // Run bit and the stopped condition
    for (int round = 0; round < 40; round++) begin
      cfg.seq_idle    = $urandom_range(0, 3) != 0;
      cfg.router_idle = $urandom_range(0, 3) != 0;
      cfg.merger_idle = $urandom_range(0, 3) != 0;
      cfg.port_idle   = ($urandom_range(0, 3) != 0) ? '1 : 16'($urandom);
      cfg.mir_idle_state = $urandom_range(0, 5) != 0;
      cfg.digest_idle = $urandom_range(0, 5) != 0;
      cfg.jrn_error   = 1'($urandom);
      cfg.jrn_failed  = 4'($urandom);
      cfg.jrn_idle    = 1'($urandom);
      data = $urandom;
      write_reg('h004, data);
      model_write('h004, data, 4'hF);
      expect_reg('h008, model_read('h008));
      expect_reg('h050, model_read('h050));

      // Sequence base load only while stopped
      pulses = load_pulses;
      data   = $urandom;
      write_reg('h020, data);
      model_write('h020, data, 4'hF);
      data = $urandom;
      write_reg('h024, data);
      model_write('h024, data, 4'hF);
      @(negedge clk);
      if (load_pulses - pulses != int'(model_stopped())) begin
        fail($sformatf(
             "seq_base_load pulses %0d with stopped %b", load_pulses - pulses, model_stopped()));
      end else if (model_stopped() && load_value !== {shadow['h024], shadow['h020]}) begin
        fail("seq_base at the load pulse differs");
      end
      check_outputs();
    end
    cfg.seq_idle    = 1'b1;
    cfg.router_idle = 1'b1;
    cfg.merger_idle = 1'b1;
    cfg.port_idle   = '1;
    cfg.jrn_idle    = 1'b1;
    cfg.mir_idle_state = 1'b1;
    cfg.digest_idle = 1'b1;

    // Unmapped and unaligned addresses
    for (int round = 0; round < 300; round++) begin
      int addr;
      addr = $urandom_range(0, 'hFFF);
      if (find_reg(addr) >= 0) continue;
      if ($urandom_range(0, 1) == 0) begin
        read_reg(addr, data, 1'b1);
      end else begin
        write_reg(addr, $urandom, 1'b1);
      end
    end
    check_all_reads();
    check_outputs();

    // Kill requests: one at a time, a second write while one is pending fails
    for (int round = 0; round < 20; round++) begin
      logic [11:0] session;
      session  = 12'($urandom);
      kill_ack = '0;
      write_reg('h060, {20'($urandom), session});
      @(negedge clk);
      if (cfg.kill_req !== (16'd1 << session[11:8]) || cfg.kill_session !== session) begin
        fail($sformatf("kill request %04h for session %03h", cfg.kill_req, session));
      end
      write_reg('h060, $urandom, 1'b1);
      if (cfg.kill_session !== session) fail("refused kill write changed the session");
      kill_ack = '1;
      while (cfg.kill_req != '0) @(negedge clk);
    end
  endtask

  task automatic test_tables();
    logic [31:0] data;
    logic [ 1:0] shown_links;

    model_reset();
    max_delay = 7;
    for (int round = 0; round < 300; round++) begin
      int port;
      int local_index;
      logic [SESS_TABLE_W-1:0] entry;
      port        = $urandom_range(0, NUM_PORTS - 1);
      local_index = $urandom_range(0, 255);
      write_reg('h080, port * 256 + local_index);
      if ($urandom_range(0, 1) == 0) begin
        // Write an entry
        entry = {$urandom, $urandom, $urandom, $urandom, $urandom};
        write_reg('h084, entry[31:0]);
        write_reg('h088, entry[63:32]);
        write_reg('h08C, entry[95:64]);
        write_reg('h090, entry[127:96]);
        write_reg('h094, {29'($urandom), entry[128], entry[129], entry[130]});
        write_reg('h098, 32'd2);
        if (!session_memory[port].exists(
                local_index
            ) || session_memory[port][local_index] !== entry) begin
          fail($sformatf("session %0d/%0d write lost", port, local_index));
        end
      end else begin
        // Read an entry back through the window
        write_reg('h098, 32'd1);
        entry = session_memory[port][local_index];
        expect_reg('h084, entry[31:0]);
        expect_reg('h088, entry[63:32]);
        expect_reg('h08C, entry[95:64]);
        expect_reg('h090, entry[127:96]);
        expect_reg('h094, {29'd0, entry[128], entry[129], entry[130]});
      end
    end

    // Instrument table while stopped. The window holds an entry as
    // {configured, link valid, link 1, link 0, kind, phase, reference, base,
    // local index, lane}, and a write sends the link valid bits as zero.
    // INSTR_INFO shows the link valid bits of the last read.
    shown_links = 2'b00;
    for (int round = 0; round < 300; round++) begin
      int index;
      logic [INSTR_TABLE_W-1:0] entry;
      logic [INSTR_TABLE_W-1:0] earlier;
      logic earlier_known;
      logic [13:0] info;
      logic [3:0] outcome;
      index = $urandom_range(0, NUM_INSTRUMENTS - 1);
      write_reg('h0A0, index);
      if ($urandom_range(0, 1) == 0) begin
        entry = {$urandom, $urandom, $urandom, $urandom};
        entry[98:97] = 2'b00;
        info = {entry[76], entry[99], entry[75:74], entry[9:2], entry[1:0]};
        outcome = ($urandom_range(0, 2) == 0) ? 4'($urandom_range(2, 7)) : TBL_OK;
        earlier_known = instr_memory.exists(index);
        earlier = earlier_known ? instr_memory[index] : '0;
        write_reg('h0A4, entry[41:10]);
        write_reg('h0A8, entry[73:42]);
        write_reg('h0AC, {16'($urandom), 2'($urandom), info});
        write_reg('h0B4, {6'($urandom), entry[96:87], 6'($urandom), entry[86:77]});
        instr_outcome = outcome;
        write_reg('h0B0, 32'd2, outcome != TBL_OK);
        instr_outcome = TBL_OK;
        if (outcome == TBL_OK) begin
          if (!instr_memory.exists(index) || instr_memory[index] !== entry) begin
            fail($sformatf("instrument %0d write lost", index));
          end
        end else if (instr_memory.exists(index) != earlier_known ||
                     (earlier_known && instr_memory[index] !== earlier)) begin
          fail($sformatf("refused instrument %0d write changed the table", index));
        end
        expect_reg('h0B8, 32'(outcome));
        expect_reg('h0AC, {16'd0, shown_links, info});
        expect_reg('h0B4, {6'd0, entry[96:87], 6'd0, entry[86:77]});
      end else begin
        logic [31:0] status;
        read_reg('h0B8, status);
        write_reg('h0B0, 32'd1);
        entry = instr_memory[index];
        shown_links = entry[98:97];
        expect_reg('h0A4, entry[41:10]);
        expect_reg('h0A8, entry[73:42]);
        expect_reg('h0AC, {16'd0, entry[98:97], entry[76], entry[99], entry[75:74], entry[9:2],
                           entry[1:0]});
        expect_reg('h0B4, {6'd0, entry[96:87], 6'd0, entry[86:77]});
        expect_reg('h0B8, status);
      end
    end

    // A write of INSTR_INFO keeps the link valid bits of the last read
    begin
      logic [31:0] info;
      int index;
      index = $urandom_range(0, NUM_INSTRUMENTS - 1);
      instr_memory[index] = {$urandom, $urandom, $urandom, $urandom};
      instr_memory[index][98:97] = 2'b11;
      write_reg('h0A0, index);
      write_reg('h0B0, 32'd1);
      read_reg('h0AC, info);
      if (info[15:14] !== 2'b11) fail("INSTR_INFO link valid bits not loaded by a read");
      write_reg('h0AC, 32'h0000_0000);
      expect_reg('h0AC, 32'h0000_C000);
      write_reg('h0AC, 32'hFFFF_FFFF, 1'b0, 4'b0011);
      expect_reg('h0AC, 32'h0000_FFFF);
    end

    // A write while running is refused with RUNNING and never reaches the
    // table. A read leaves INSTR_STATUS as it was.
    write_reg('h004, 32'd1);
    for (int round = 0; round < 20; round++) begin
      int accesses_then;
      accesses_then = table_accesses;
      write_reg('h0A0, $urandom_range(0, NUM_INSTRUMENTS - 1));
      write_reg('h0B0, 32'd2, 1'b1);
      if (last_wait != 0) fail("refused instrument write waited");
      if (table_accesses != accesses_then) fail("refused instrument write reached the table");
      expect_reg('h0B8, 32'(TBL_RUNNING));
      write_reg('h0B0, 32'd1);
      if (table_accesses != accesses_then + 1)
        fail("instrument read while running did not complete");
      expect_reg('h0B8, 32'(TBL_RUNNING));
    end

    // Stopped also needs every unit idle
    write_reg('h004, 32'd0);
    cfg.merger_idle = 1'b0;
    write_reg('h0B0, 32'd2, 1'b1);
    cfg.merger_idle = 1'b1;
    cfg.port_idle   = 16'hFFFE;
    write_reg('h0B0, 32'd2, 1'b1);
    cfg.port_idle = '1;
    write_reg('h0B0, 32'd2);

    // Commands other than read and write do nothing
    begin
      int accesses_then;
      accesses_then = table_accesses;
      write_reg('h098, 32'd3);
      write_reg('h0B0, 32'd0);
      if (table_accesses != accesses_then) fail("unknown table command reached a table");
    end

    // Zero-delay responders still give one wait state at least
    max_delay = 0;
    write_reg('h098, 32'd1);
    if (last_wait == 0) fail("table command completed without a wait state");
  endtask

  // Expected value of a 64-bit pair, from the snapshots of its last read
  function automatic logic [63:0] pair_value(int addr);
    int low_addr;
    int lane;
    int kind;
    low_addr = addr & ~4;
    if (low_addr == 'h028) return snapshot_next_seq;
    if (low_addr == 'h040) return snapshot_commit;
    if (low_addr < PORT_GROUP) return snapshot_count[(low_addr-'h100)/8];
    if (low_addr < LANE_GROUP) begin
      return snapshot_port[(low_addr-PORT_GROUP)/'h20][((low_addr-PORT_GROUP)%'h20)/8];
    end
    lane = (low_addr - LANE_GROUP) / 'h40;
    kind = ((low_addr - LANE_GROUP) % 'h40) / 8;
    if (lane >= NUM_LANES) return '0;
    if (kind < LANE_KINDS) return snapshot_lane[lane][kind];
    if (kind == LANE_KINDS) return 64'(snapshot_resting[lane]);
    return 64'(LANE_SLOTS - int'(snapshot_resting[lane]));
  endfunction

  // A low read latches its high half, and a high read of that pair returns
  // it until another low read takes the latch
  task automatic read_pair(int addr);
    logic [31:0] data;
    logic [63:0] value;
    logic [31:0] want;
    read_reg(addr, data);
    value = pair_value(addr);
    if ((addr & 4) == 0) begin
      want       = value[31:0];
      latch_addr = addr;
      latch_high = value[63:32];
    end else begin
      want = (latch_addr == addr - 4) ? latch_high : value[63:32];
    end
    if (data !== want) fail($sformatf("pair read %03h gave %08h, expected %08h", addr, data, want));
  endtask

  // Low address of a random pair: next sequence, journal commit, engine,
  // port and lane counters, lanes the build lacks included
  function automatic int random_pair();
    case ($urandom_range(
        0, 5
    ))
      0: return ($urandom_range(0, 1) == 0) ? 'h028 : 'h040;
      1: return 'h100 + 8 * $urandom_range(0, NUM_COUNTERS - 1);
      2, 3: return port_addr($urandom_range(0, NUM_PORTS - 1), $urandom_range(0, PORT_KINDS - 1));
      default:
      return lane_addr($urandom_range(0, MAX_LANES - 1), $urandom_range(0, LANE_KINDS + 1));
    endcase
  endfunction

  // Port counters preloaded near a wrap of the low half, like the engine
  // counters below
  logic [63:0] port_preload     [NUM_PORTS][PORT_KINDS];
  bit          port_preload_mask[NUM_PORTS][PORT_KINDS];
  event        port_preload_now;

  for (genvar p = 0; p < NUM_PORTS; p++) begin : g_port_preload
    for (genvar k = 0; k < PORT_KINDS; k++) begin : g_kind
      always @(port_preload_now) begin
        if (port_preload_mask[p][k]) begin
          u_dut.u_counters.g_port_count[p].g_value[k].u_count.low = port_preload[p][k][31:0];
          u_dut.u_counters.g_port_count[p].g_value[k].u_count.high = port_preload[p][k][63:32];
          u_dut.u_counters.g_port_count[p].g_value[k].u_count.high_plus_one = port_preload[p][k][63:32] + 1;
        end
      end
    end
  end

  task automatic preload_ports();
    ->port_preload_now;
    #0;
    foreach (port_preload_mask[p, k]) begin
      if (port_preload_mask[p][k]) model_port[p][k] = port_preload[p][k];
    end
  endtask

  task automatic test_counters();
    int pairs;

    // Preload engine counters and every other port counter just below a
    // wrap of the low half. The design counts from these values, so the
    // model starts there too.
    event_percent = 0;
    repeat (3) @(negedge clk);
    for (int c = 0; c < NUM_COUNTERS; c += 2) begin
      preload_value[c] = {32'($urandom_range(0, 5)), 32'hFFFF_FFFF - 32'($urandom_range(0, 40))};
    end
    preload(13'b1_0101_0101_0101);
    foreach (port_preload_mask[p, k]) begin
      port_preload_mask[p][k] = ((p + k) % 2) == 0;
      port_preload[p][k] = {32'($urandom_range(0, 5)), 32'hFFFF_FFFF - 32'($urandom_range(0, 40))};
    end
    preload_ports();
    event_percent = 50;
    resting_percent = 5;

    // Low then high of one pair, with gaps
    pairs = 0;
    for (int round = 0; round < 1500; round++) begin
      int addr;
      addr = random_pair();
      read_pair(addr);
      gap();
      read_pair(addr + 4);
      pairs++;
    end

    // Interleaved pairs: the second low read takes the latch, so the first
    // high read returns the current high half
    for (int round = 0; round < 300; round++) begin
      int first;
      int second;
      first  = random_pair();
      second = random_pair();
      read_pair(first);
      read_pair(second);
      read_pair(first + 4);
      read_pair(second + 4);
    end

    // Reads placed at every distance from a wrap, so one lands on the cycle
    // where the high half still owes the carry
    for (int distance = 0; distance < 8; distance++) begin
      event_percent = 0;
      repeat (3) @(negedge clk);
      preload_value[0] = {32'h0000_0007, 32'hFFFF_FFFC};
      preload(8'b0000_0001);
      event_percent = 100;
      repeat (distance) @(negedge clk);
      read_pair('h100);
      read_pair('h104);
    end
    for (int distance = 0; distance < 8; distance++) begin
      event_percent = 0;
      repeat (3) @(negedge clk);
      foreach (port_preload_mask[p, k]) port_preload_mask[p][k] = (p == 5) && (k == 1);
      port_preload[5][1] = {32'h0000_0003, 32'hFFFF_FFFD};
      preload_ports();
      event_percent = 100;
      repeat (distance) @(negedge clk);
      read_pair(port_addr(5, 1));
      read_pair(port_addr(5, 1) + 4);
    end
    // A low read in the counter groups takes the latch from an engine pair,
    // and the reverse. Each first pair moves its high half in between.
    for (int round = 0; round < 100; round++) begin
      int engine_pair;
      engine_pair = ($urandom_range(0, 1) == 0) ? 'h028 : 'h040;
      read_pair(engine_pair);
      repeat (40) @(negedge clk);
      read_pair(port_addr($urandom_range(0, NUM_PORTS - 1), $urandom_range(0, PORT_KINDS - 1)));
      read_pair(engine_pair + 4);
    end
    for (int round = 0; round < 8; round++) begin
      event_percent = 0;
      repeat (3) @(negedge clk);
      foreach (port_preload_mask[p, k]) port_preload_mask[p][k] = (p == 9) && (k == 0);
      port_preload[9][0] = {32'h0000_0001, 32'hFFFF_FFFF - 32'(round)};
      preload_ports();
      event_percent = 100;
      read_pair(port_addr(9, 0));
      repeat (10) @(negedge clk);
      read_pair('h028);
      read_pair(port_addr(9, 0) + 4);
    end

    event_percent   = 0;
    resting_percent = 0;
    $display("tb_csr: %0d pairs read low then high", pairs);
  endtask

  // ==========================================================================
  // Access timing
  // ==========================================================================

  // Wait states of the interface specification, register access timing: 0
  // for a write below 0x200 that starts no table access, 1 for any read and
  // for a write at 0x200 or above. A table command raises its request in
  // the first access cycle and completes one cycle after the acknowledge,
  // so a table that acknowledges in access cycle d + 1 gives d + 1.
  task automatic timed_access(logic write, int addr, logic [31:0] data, int want,
                              logic want_error = 1'b0);
    logic [31:0] rdata;
    logic        error;
    apb_access(write, addr, data, 4'hF, rdata, error);
    if (error !== want_error) begin
      fail($sformatf("%s %03h: PSLVERR %b, expected %b", write ? "write" : "read", addr, error,
                     want_error));
    end
    if (last_wait != want) begin
      fail($sformatf("%s %03h of %08h took %0d wait states, expected %0d",
                     write ? "write" : "read", addr, data, last_wait, want));
    end
  endtask

  task automatic test_timing();
    logic [31:0] data;

    model_reset();

    // Every register of the map, reads first so that writes change nothing read
    foreach (regs[n]) begin
      timed_access(1'b0, regs[n].addr, '0, 1);
    end
    timed_access(1'b0, 'h05C, '0, 1, 1'b1);
    timed_access(1'b0, 'h0FE, '0, 1, 1'b1);
    timed_access(1'b0, 'h7FC, '0, 1, 1'b1);

    foreach (regs[n]) begin
      int addr;
      addr = regs[n].addr;
      if (addr inside {'h054, 'h060, 'h098, 'h0B0}) continue;
      if (regs[n].access == RO) begin
        timed_access(1'b1, addr, 32'($urandom), addr >= PORT_GROUP ? 1 : 0);
      end else begin
        timed_access(1'b1, addr, shadow[addr], 0);
      end
    end
    timed_access(1'b1, 'h054, 32'd0, 0);
    timed_access(1'b1, 'h060, 32'd0, 0);
    timed_access(1'b1, 'h05C, '0, 0, 1'b1);
    timed_access(1'b1, 'h7FC, '0, 1, 1'b1);

    // Commands that start no table access
    timed_access(1'b1, 'h098, 32'd0, 0);
    timed_access(1'b1, 'h098, 32'd3, 0);
    timed_access(1'b1, 'h0B0, 32'd0, 0);
    timed_access(1'b1, 'h0B0, 32'd3, 0);

    // Table commands against a table that acknowledges after a known delay
    for (int delay = 0; delay <= 7; delay++) begin
      min_delay = delay;
      max_delay = delay;
      for (int port = 0; port < NUM_PORTS; port += 5) begin
        timed_access(1'b1, 'h080, port * 256 + $urandom_range(0, 255), 0);
        timed_access(1'b1, 'h098, 32'd2, delay + 1);
        timed_access(1'b1, 'h098, 32'd1, delay + 1);
      end
      timed_access(1'b1, 'h0A0, $urandom_range(0, NUM_INSTRUMENTS - 1), 0);
      timed_access(1'b1, 'h0B0, 32'd2, delay + 1);
      timed_access(1'b1, 'h0B0, 32'd1, delay + 1);

      // A write that the router refuses takes as long and gives PSLVERR
      instr_outcome = 4'($urandom_range(2, 7));
      timed_access(1'b1, 'h0B0, 32'd2, delay + 1, 1'b1);
      instr_outcome = TBL_OK;
    end

    // An instrument write while running is refused at once. A read while
    // running takes 2 wait states, with the router acknowledging in the
    // cycle after the request.
    min_delay = 1;
    max_delay = 1;
    timed_access(1'b1, 'h004, 32'd1, 0);
    timed_access(1'b1, 'h0B0, 32'd2, 0, 1'b1);
    repeat (8) timed_access(1'b1, 'h0B0, 32'd1, 2);
    timed_access(1'b1, 'h004, 32'd0, 0);
    min_delay = 0;
    max_delay = 7;

    // Mixed transfers keep their wait states
    repeat (50) begin
      int pick;
      pick = $urandom_range(0, regs.size() - 1);
      if ($urandom_range(0, 1) == 0) begin
        timed_access(1'b0, regs[pick].addr, '0, 1);
      end else begin
        timed_access(1'b1, 'h084 + 4 * $urandom_range(0, 3), 32'($urandom), 0);
      end
    end
    read_reg('h000, data);
    if (data !== ID_EXPECTED) fail("ID lost after the timing walk");
  endtask

  task automatic test_reset();
    logic [31:0] data;
    int          in_access;
    logic [63:0] counted_before;

    in_access = 0;
    // Reset in the middle of a table access, with events counting
    model_reset();
    max_delay = 7;
    for (int round = 0; round < 20; round++) begin
      event_percent = 90;
      write_reg('h00C, $urandom);
      write_reg('h080, $urandom_range(0, 4095));
      write_reg('h0C0, mirror_ctrl(
                $urandom_range(0, 2), 1'($urandom), $urandom_range(2, 16)));
      write_reg('h0C4, $urandom_range(3, 'hFFFF));
      fork
        begin
          logic [31:0] rdata;
          logic        error;
          apb_access(1'b1, 'h098, 32'd1, 4'hF, rdata, error);
        end
      join_none
      repeat ($urandom_range(1, 4)) @(negedge clk);
      if (u_dut.busy_q) in_access++;
      counted_before = u_dut.port_value[round%NUM_PORTS][0];
      rst_n = 1'b0;
      disable fork;
      repeat ($urandom_range(
          1, 3
      )) begin
        @(negedge clk);
        if (apb.pready !== 1'b0) fail("PREADY high in reset");
        if (u_dut.u_tables.sess_req_q !== 1'b0) fail("session request held in reset");
      end
      @(negedge clk);
      apb.psel    = 1'b0;
      apb.penable = 1'b0;
      rst_n       = 1'b1;
      model_reset();

      // An access in the first cycle after reset: a setting read or write,
      // a kill request, or a counter that counted before the reset
      event_percent = 0;
      case (round % 5)
        0: expect_reg('h018, 32'hFFFF);
        1: begin
          write_reg('h014, 32'h1234);
          model_write('h014, 32'h1234, 4'hF);
        end
        2: begin
          logic [11:0] session;
          session  = 12'($urandom);
          kill_ack = '0;
          write_reg('h060, {20'd0, session});
          @(negedge clk);
          if (cfg.kill_req !== (16'd1 << session[11:8]) || cfg.kill_session !== session) begin
            fail($sformatf("kill request %04h for session %03h after reset", cfg.kill_req, session
                 ));
          end
          kill_ack = '1;
          while (cfg.kill_req != '0) @(negedge clk);
        end
        4: begin
          mirror_write('h0C0, mirror_ctrl(MIR_STANDBY, 1'b1, 4));
          write_kill(12'($urandom));
          mirror_write('h0C0, mirror_ctrl(MIR_OFF, 1'b0, 8));
        end
        default: begin
          if (counted_before == 0) fail("no port counter moved before the reset");
          expect_reg(port_addr(round % NUM_PORTS, 0), '0);
        end
      endcase
      foreach (regs[n]) begin
        if (regs[n].access != WO && !(regs[n].addr inside {'h028, 'h02C, 'h040, 'h044})) begin
          expect_reg(regs[n].addr, model_read(regs[n].addr));
        end
      end
      check_outputs();
    end
    if (in_access < 5) fail($sformatf("only %0d resets landed inside a table access", in_access));
  endtask

  // SEQ_BASE written while stopped loads the sequencer, and written while
  // running it only changes the setting
  task automatic seq_base_write(logic [31:0] low, logic [31:0] high, logic [3:0] strb,
                                logic expect_load);
    int pulses;
    pulses = load_pulses;
    write_reg('h020, low, 1'b0, strb);
    model_write('h020, low, strb);
    gap();
    write_reg('h024, high, 1'b0, strb);
    model_write('h024, high, strb);
    @(negedge clk);
    if (load_pulses - pulses != int'(expect_load)) begin
      fail($sformatf("%0d seq_base_load pulses, expected %0d", load_pulses - pulses, expect_load));
    end else if (expect_load && load_value !== {shadow['h024], shadow['h020]}) begin
      fail($sformatf("seq_base %016h at the load pulse", load_value));
    end
    expect_reg('h020, shadow['h020]);
    expect_reg('h024, shadow['h024]);
    check_outputs();
  endtask

  task automatic test_seq_base();
    logic run;
    model_reset();
    seq_base_write(32'd1000, 32'd0, 4'hF, 1'b1);
    set_run(1);
    seq_base_write(32'd77, 32'd1, 4'hF, 1'b0);
    set_run(0);
    seq_base_write(32'd5, 32'd0, 4'hF, 1'b1);
    seq_base_write(32'hFFFF_FFF8, 32'hFFFF_FFFF, 4'hF, 1'b1);

    // Any order of settings, strobes and RUN, with other settings written
    // between, which must leave the base alone
    for (int round = 0; round < 60; round++) begin
      int other [8] = '{'h00C, 'h014, 'h018, 'h030, 'h034, 'h038, 'h03C, 'h048};
      int addr;
      logic [31:0] value;
      run = $urandom_range(0, 2) == 0;
      if (run !== shadow['h004][0]) set_run(run);
      seq_base_write($urandom, $urandom, ($urandom_range(0, 2) == 0) ? 4'($urandom) : 4'hF, !run);
      addr  = other[$urandom_range(0, 7)];
      value = $urandom;
      write_reg(addr, value);
      model_write(addr, value, 4'hF);
      gap();
      check_outputs();
    end
    set_run(0);
  endtask

  // Reset from the cycle in which PREADY would rise, for each kind of
  // completion: a write without wait state, a refused write, a read and a
  // write to the counter groups
  task automatic reset_in_access(logic write, int addr, int waits);
    apb.psel    = 1'b1;
    apb.penable = 1'b0;
    apb.pwrite  = write;
    apb.paddr   = APB_ADDR_W'(addr);
    apb.pwdata  = $urandom;
    apb.pstrb   = write ? 4'hF : 4'h0;
    @(negedge clk);
    apb.penable = 1'b1;
    repeat (waits) @(negedge clk);
    rst_n = 1'b0;
    repeat ($urandom_range(1, 3)) @(negedge clk);
    apb.psel    = 1'b0;
    apb.penable = 1'b0;
    rst_n       = 1'b1;
    model_reset();
    last_progress = cycle;
  endtask

  task automatic test_reset_ready();
    reset_accesses = 0;
    for (int round = 0; round < 24; round++) begin
      case (round % 4)
        0: reset_in_access(1'b1, 'h014, 0);
        1: reset_in_access(1'b1, 'h05C, 0);
        2: reset_in_access(1'b0, regs[$urandom_range(0, regs.size() - 1)].addr, 1);
        default: reset_in_access(1'b1, port_addr($urandom_range(0, NUM_PORTS - 1), 0), 1);
      endcase
      gap();

      // An access in the first cycle after reset finds the reset values
      expect_reg('h014, 32'd0);
      expect_reg('h018, 32'hFFFF);
      check_outputs();
    end
    if (reset_accesses < 24) fail($sformatf("only %0d reset cycles inside an access", reset_accesses));
  endtask

  // ==========================================================================
  // Mirror registers
  // ==========================================================================

  task automatic test_mirror();
    logic [31:0] data;
    int          counts        [5];
    int          walk_refused;

    model_reset();

    // Reset values, settings outputs and no pulse
    for (int addr = 'h0C0; addr <= 'h0E0; addr += 4) expect_reg(addr, model_read(addr));
    check_outputs();
    if (cfg.mir_detach !== 1'b0 || cfg.mir_failover !== 1'b0) fail("mirror pulse after reset");
    if (cfg.mir_mode !== MIR_OFF || cfg.mir_interval !== 5'd8 || cfg.mir_idle !== 16'd64) begin
      fail("mirror settings outputs after reset");
    end

    // Every mode, QUIET and INTERVAL from OFF, with the unused bits set,
    // then back to OFF by detach or failover
    for (int interval = 2; interval <= 16; interval++) begin
      for (int mode = 0; mode < 3; mode++) begin
        data = ($urandom & ~32'h1F13) | mirror_ctrl(mode, 1'($urandom), interval);
        mirror_case("setting from OFF", 'h0C0, data, 1'b0);
        if (mode != MIR_OFF) begin
          mirror_case("back to OFF", 'h0C0, mirror_ctrl(MIR_OFF, 1'b0, $urandom_range(0, 31)),
                      1'b0);
        end
      end
    end

    // Refused values while stopped
    mirror_case("MODE 3", 'h0C0, mirror_ctrl(3, 1'b0, 8), 1'b1);
    mirror_case("INTERVAL 1", 'h0C0, mirror_ctrl(MIR_OFF, 1'b0, 1), 1'b1);
    mirror_case("INTERVAL 17", 'h0C0, mirror_ctrl(MIR_OFF, 1'b0, 17), 1'b1);
    mirror_case("INTERVAL 0", 'h0C0, mirror_ctrl(MIR_PRIMARY, 1'b0, 0), 1'b1);
    mirror_case("INTERVAL 31", 'h0C0, mirror_ctrl(MIR_STANDBY, 1'b0, 31), 1'b1);
    mirror_case("INTERVAL 2", 'h0C0, mirror_ctrl(MIR_OFF, 1'b1, 2), 1'b0);
    mirror_case("INTERVAL 16", 'h0C0, mirror_ctrl(MIR_OFF, 1'b0, 16), 1'b0);

    // MIRROR_IDLE, the strobed case merging over the value it holds
    mirror_case("MIRROR_IDLE 2", 'h0C4, 32'd2, 1'b1);
    mirror_case("MIRROR_IDLE 0", 'h0C4, 32'd0, 1'b1);
    mirror_case("MIRROR_IDLE 3", 'h0C4, 32'd3, 1'b0);
    mirror_case("MIRROR_IDLE 65535", 'h0C4, 32'hFFFF_FFFF, 1'b0);
    mirror_case("MIRROR_IDLE 256", 'h0C4, 32'h0000_0100, 1'b0);
    mirror_case("MIRROR_IDLE low byte 2", 'h0C4, 32'h0000_0002, 1'b0, 4'b0001);
    mirror_case("MIRROR_IDLE 2 by strobes", 'h0C4, 32'h0000_0002, 1'b1, 4'b0011);
    set_run(1);
    mirror_case("MIRROR_IDLE running", 'h0C4, 32'd100, 1'b1);
    set_run(0);
    cfg.mir_idle_state = 1'b0;
    mirror_case("MIRROR_IDLE mirror busy", 'h0C4, 32'd100, 1'b1);
    expect_reg('h008, model_read('h008));
    if (model_read('h008) !== 32'h4) fail("STATUS.IDLE model with the mirror busy");
    cfg.mir_idle_state = 1'b1;
    cfg.digest_idle    = 1'b0;
    mirror_case("MIRROR_IDLE digest busy", 'h0C4, 32'd100, 1'b1);
    mirror_case("OFF setting digest busy", 'h0C0, mirror_ctrl(MIR_OFF, 1'b0, 9), 1'b1);
    expect_reg('h008, model_read('h008));
    cfg.digest_idle = 1'b1;
    expect_reg('h008, 32'h5);
    mirror_case("MIRROR_IDLE stopped", 'h0C4, 32'd100, 1'b0);

    // PRIMARY: settings only while stopped, never to STANDBY, detach at any time
    mirror_case("OFF to PRIMARY", 'h0C0, mirror_ctrl(MIR_PRIMARY, 1'b1, 5), 1'b0);
    mirror_case("PRIMARY to STANDBY", 'h0C0, mirror_ctrl(MIR_STANDBY, 1'b0, 5), 1'b1);
    mirror_case("PRIMARY to MODE 3", 'h0C0, mirror_ctrl(3, 1'b0, 5), 1'b1);
    mirror_case("PRIMARY setting stopped", 'h0C0, mirror_ctrl(MIR_PRIMARY, 1'b0, 6), 1'b0);
    set_run(1);
    mirror_case("PRIMARY setting running", 'h0C0, mirror_ctrl(MIR_PRIMARY, 1'b1, 7), 1'b1);
    set_busy(1);
    cfg.mir_started   = 1'b1;
    cfg.mir_in_flight = 1'b1;
    mirror_case("detach running", 'h0C0, mirror_ctrl(MIR_OFF, 1'b1, 20), 1'b0);
    if (shadow['h0C0] !== mirror_ctrl(MIR_OFF, 1'b0, 6)) fail("detach changed more than MODE");
    mirror_case("OFF to PRIMARY after STARTED", 'h0C0, mirror_ctrl(MIR_PRIMARY, 1'b0, 6), 1'b1);
    set_run(0);
    set_busy(0);
    cfg.mir_in_flight = 1'b0;
    mirror_case("OFF to PRIMARY after STARTED, stopped", 'h0C0, mirror_ctrl(MIR_PRIMARY, 1'b0, 6),
                1'b1);
    mirror_case("OFF to STANDBY after STARTED", 'h0C0, mirror_ctrl(MIR_STANDBY, 1'b0, 6), 1'b1);
    mirror_case("OFF setting after STARTED", 'h0C0, mirror_ctrl(MIR_OFF, 1'b1, 12), 1'b0);
    cfg.mir_started = 1'b0;

    // A detach with strobes that leave MODE alone is a setting write
    mirror_case("OFF to PRIMARY again", 'h0C0, mirror_ctrl(MIR_PRIMARY, 1'b0, 12), 1'b0);
    mirror_case("PRIMARY INTERVAL by strobe", 'h0C0, mirror_ctrl(MIR_OFF, 1'b0, 3), 1'b0,
                4'b0010);
    write_kill(12'($urandom));
    mirror_case("detach stopped", 'h0C0, mirror_ctrl(MIR_OFF, 1'b1, 16), 1'b0);
    if (shadow['h0C0] !== mirror_ctrl(MIR_OFF, 1'b0, 3)) fail("detach changed more than MODE");

    // STANDBY: no kills, failover with RUN low and nothing in flight
    mirror_case("OFF to STANDBY", 'h0C0, mirror_ctrl(MIR_STANDBY, 1'b1, 2), 1'b0);
    for (int round = 0; round < 4; round++) write_kill(12'($urandom));
    mirror_case("STANDBY setting stopped", 'h0C0, mirror_ctrl(MIR_STANDBY, 1'b1, 4), 1'b0);
    mirror_case("STANDBY to MODE 3", 'h0C0, mirror_ctrl(3, 1'b0, 4), 1'b1);
    set_run(1);
    mirror_case("STANDBY setting running", 'h0C0, mirror_ctrl(MIR_STANDBY, 1'b0, 4), 1'b1);
    mirror_case("failover RUN high", 'h0C0, mirror_ctrl(MIR_PRIMARY, 1'b1, 4), 1'b1);
    mirror_case("failover to OFF RUN high", 'h0C0, mirror_ctrl(MIR_OFF, 1'b0, 4), 1'b1);
    set_run(0);
    cfg.mir_in_flight = 1'b1;
    mirror_case("failover in flight", 'h0C0, mirror_ctrl(MIR_PRIMARY, 1'b1, 4), 1'b1);
    mirror_case("failover to OFF in flight", 'h0C0, mirror_ctrl(MIR_OFF, 1'b1, 4), 1'b1);
    cfg.mir_in_flight = 1'b0;
    set_busy(1);
    cfg.mir_started = 1'b1;
    mirror_case("failover not stopped", 'h0C0, mirror_ctrl(MIR_PRIMARY, 1'b1, 11), 1'b0);
    if (shadow['h0C0] !== mirror_ctrl(MIR_PRIMARY, 1'b0, 4)) fail("failover kept QUIET");
    write_kill(12'($urandom));
    mirror_case("detach after failover", 'h0C0, mirror_ctrl(MIR_OFF, 1'b0, 4), 1'b0);
    set_busy(0);
    cfg.mir_started = 1'b0;
    mirror_case("OFF to STANDBY for OFF", 'h0C0, mirror_ctrl(MIR_STANDBY, 1'b1, 13), 1'b0);
    mirror_case("failover to OFF", 'h0C0, mirror_ctrl(MIR_OFF, 1'b1, 2), 1'b0);
    if (shadow['h0C0] !== mirror_ctrl(MIR_OFF, 1'b0, 13)) fail("failover to OFF kept QUIET");

    // Status fields read their inputs
    for (int round = 0; round < 100; round++) begin
      cfg.mir_started       = 1'($urandom);
      cfg.mir_in_flight     = 1'($urandom);
      cfg.mir_link_error    = 1'($urandom);
      cfg.mir_link_cause    = 3'($urandom);
      cfg.mir_held          = 1'($urandom);
      cfg.mir_mismatch      = 2'($urandom);
      cfg.mir_compared_any  = 1'($urandom);
      cfg.mir_fail_interval = $urandom;
      cfg.mir_fail_first    = {$urandom, $urandom};
      cfg.mir_fail_last     = {$urandom, $urandom};
      cfg.mir_last_compared = $urandom;
      for (int addr = 'h0C8; addr <= 'h0E0; addr += 4) expect_reg(addr, model_read(addr));
    end
    for (int bit_index = 0; bit_index < 10; bit_index++) begin
      mirror_status_idle();
      case (bit_index)
        0: cfg.mir_link_error = 1'b1;
        1: cfg.mir_link_cause = 3'd1;
        2: cfg.mir_link_cause = 3'd2;
        3: cfg.mir_link_cause = 3'd4;
        4: cfg.mir_mismatch = 2'b01;
        5: cfg.mir_mismatch = 2'b10;
        6: cfg.mir_compared_any = 1'b1;
        7: cfg.mir_in_flight = 1'b1;
        8: cfg.mir_held = 1'b1;
        default: cfg.mir_started = 1'b1;
      endcase
      expect_reg('h0C8, 32'd1 << bit_index);
    end
    mirror_status_idle();

    // Counters count their strobes
    foreach (counts[k]) counts[k] = 0;
    for (int round = 0; round < 300; round++) begin
      @(posedge clk);
      for (int k = 0; k < 5; k++) begin
        mirror_strobes[k] = $urandom_range(0, 2) == 0;
        counts[k] += int'(mirror_strobes[k]);
      end
    end
    @(posedge clk);
    mirror_strobes = '0;
    repeat (4) @(negedge clk);
    for (int k = 0; k < 5; k++) begin
      expect_reg('h140 + 8 * k, 32'(counts[k]));
      expect_reg('h144 + 8 * k, 32'd0);
      if (counts[k] == 0) fail($sformatf("mirror counter %0d saw no strobe", k));
    end

    // Random walk over the rules, inputs and writes
    walk_refused = 0;
    for (int round = 0; round < 600; round++) begin
      int pick;
      pick = $urandom_range(0, 9);
      if (pick == 0) set_run(1'($urandom_range(0, 2) == 0));
      set_busy($urandom_range(0, 3) == 0);
      cfg.mir_started   = $urandom_range(0, 3) == 0;
      cfg.mir_in_flight = $urandom_range(0, 3) == 0;
      if (pick == 1) begin
        write_kill(12'($urandom));
      end else if (pick == 2) begin
        data = ($urandom_range(0, 1) == 0) ? $urandom_range(0, 5) : $urandom;
        mirror_write('h0C4, data, ($urandom_range(0, 3) == 0) ? 4'($urandom) : 4'hF);
      end else begin
        data = mirror_ctrl($urandom_range(0, 3), 1'($urandom),
                           ($urandom_range(0, 4) == 0) ? $urandom_range(0, 31) : $urandom_range(2, 16));
        if ($urandom_range(0, 3) == 0) data |= $urandom & ~32'h1F13;
        if (model_refuses('h0C0, data, 4'hF)) walk_refused++;
        mirror_write('h0C0, data, ($urandom_range(0, 5) == 0) ? 4'($urandom) : 4'hF);
      end
    end
    set_busy(0);
    mirror_status_idle();
    $display("tb_csr: mirror writes taken as setting %0d, detach %0d, failover %0d, refused %0d",
             mirror_taken[TAKE_SETTING], mirror_taken[TAKE_DETACH], mirror_taken[TAKE_FAILOVER],
             mirror_taken[TAKE_REFUSED]);
    if (mirror_taken[TAKE_DETACH] < 10 || mirror_taken[TAKE_FAILOVER] < 10 ||
        mirror_taken[TAKE_REFUSED] < 50 || walk_refused == 0) begin
      fail("random walk took too few detach, failover or refused writes");
    end
  endtask

  // ==========================================================================
  // Main
  // ==========================================================================

  initial begin
    errors         = 0;
    cycle          = 0;
    last_progress  = 0;
    table_accesses = 0;
    $display("tb_csr: test %s", test_name);
    repeat (4) @(negedge clk);
    if (apb.pready !== 1'b0) fail("PREADY high in reset");
    rst_n = 1'b1;
    model_reset();

    case (test_name)
      "regs":     test_regs();
      "tables":   test_tables();
      "counters": test_counters();
      "reset":    test_reset();
      "reset_ready": test_reset_ready();
      "seq_base": test_seq_base();
      "timing":   test_timing();
      "mirror":   test_mirror();
      default:    fail($sformatf("unknown test %s", test_name));
    endcase

    $display("tb_csr: %0d cycles", cycle);
    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED");
    $finish;
  end

endmodule

module tb_csr_one_lane;
  tb_csr #(
      .NUM_LANES (1),
      .LANE_SLOTS(hsm_pkg::PNR_LANE_SLOTS)
  ) u_tb ();
endmodule
