// ============================================================================
// hsm_csr.sv : APB4 registers, table windows and counters
// ============================================================================

module hsm_csr
  import hsm_pkg::*;
#(
    parameter int NUM_LANES  = FULL_LANES,
    parameter int LANE_SLOTS = FULL_LANE_SLOTS
) (
    input logic                clk,
    input logic                rst_n,
          hsm_apb_if.completer apb,
          hsm_cfg_if.csr       cfg,
          hsm_table_if.csr     session_tables[NUM_PORTS],
          hsm_table_if.csr     instr_table,
          hsm_stat_if.csr      stat
);

  // ==========================================================================
  // Register map
  // ==========================================================================

  localparam logic [APB_ADDR_W-1:0] ADDR_ID = 12'h000;
  localparam logic [APB_ADDR_W-1:0] ADDR_CTRL = 12'h004;
  localparam logic [APB_ADDR_W-1:0] ADDR_STATUS = 12'h008;
  localparam logic [APB_ADDR_W-1:0] ADDR_PORT_ENABLE = 12'h00C;
  localparam logic [APB_ADDR_W-1:0] ADDR_LANE_ENABLE = 12'h010;
  localparam logic [APB_ADDR_W-1:0] ADDR_HOLD_WINDOW = 12'h014;
  localparam logic [APB_ADDR_W-1:0] ADDR_MAX_QUANTITY = 12'h018;
  localparam logic [APB_ADDR_W-1:0] ADDR_ACTIVITY = 12'h01C;
  localparam logic [APB_ADDR_W-1:0] ADDR_SEQ_BASE_LO = 12'h020;
  localparam logic [APB_ADDR_W-1:0] ADDR_SEQ_BASE_HI = 12'h024;
  localparam logic [APB_ADDR_W-1:0] ADDR_NEXT_SEQ_LO = 12'h028;
  localparam logic [APB_ADDR_W-1:0] ADDR_JRN_BASE_LO = 12'h030;
  localparam logic [APB_ADDR_W-1:0] ADDR_JRN_BASE_HI = 12'h034;
  localparam logic [APB_ADDR_W-1:0] ADDR_JRN_PAGES_LOG2 = 12'h038;
  localparam logic [APB_ADDR_W-1:0] ADDR_JRN_IDLE_FLUSH = 12'h03C;
  localparam logic [APB_ADDR_W-1:0] ADDR_JRN_COMMIT_LO = 12'h040;
  localparam logic [APB_ADDR_W-1:0] ADDR_JRN_CONSUMER_LO = 12'h048;
  localparam logic [APB_ADDR_W-1:0] ADDR_JRN_CONSUMER_HI = 12'h04C;
  localparam logic [APB_ADDR_W-1:0] ADDR_JRN_STATUS = 12'h050;
  localparam logic [APB_ADDR_W-1:0] ADDR_JRN_RETRY = 12'h054;
  localparam logic [APB_ADDR_W-1:0] ADDR_KILL_SESSION = 12'h060;
  localparam logic [APB_ADDR_W-1:0] ADDR_SESS_INDEX = 12'h080;
  localparam logic [APB_ADDR_W-1:0] ADDR_SESS_DATA0 = 12'h084;
  localparam logic [APB_ADDR_W-1:0] ADDR_SESS_DATA1 = 12'h088;
  localparam logic [APB_ADDR_W-1:0] ADDR_SESS_DATA2 = 12'h08C;
  localparam logic [APB_ADDR_W-1:0] ADDR_SESS_DATA3 = 12'h090;
  localparam logic [APB_ADDR_W-1:0] ADDR_SESS_FLAGS = 12'h094;
  localparam logic [APB_ADDR_W-1:0] ADDR_SESS_CMD = 12'h098;
  localparam logic [APB_ADDR_W-1:0] ADDR_INSTR_INDEX = 12'h0A0;
  localparam logic [APB_ADDR_W-1:0] ADDR_INSTR_BASE = 12'h0A4;
  localparam logic [APB_ADDR_W-1:0] ADDR_INSTR_REF = 12'h0A8;
  localparam logic [APB_ADDR_W-1:0] ADDR_INSTR_INFO = 12'h0AC;
  localparam logic [APB_ADDR_W-1:0] ADDR_INSTR_CMD = 12'h0B0;
  localparam logic [APB_ADDR_W-1:0] ADDR_INSTR_LEGS = 12'h0B4;
  localparam logic [APB_ADDR_W-1:0] ADDR_INSTR_STATUS = 12'h0B8;
  localparam logic [APB_ADDR_W-1:0] ADDR_MIRROR_CTRL = 12'h0C0;
  localparam logic [APB_ADDR_W-1:0] ADDR_MIRROR_IDLE = 12'h0C4;
  localparam logic [APB_ADDR_W-1:0] ADDR_MIRROR_STATUS = 12'h0C8;
  localparam logic [APB_ADDR_W-1:0] ADDR_MIRROR_FAIL_INTERVAL = 12'h0CC;
  localparam logic [APB_ADDR_W-1:0] ADDR_MIRROR_FAIL_FIRST_LO = 12'h0D0;
  localparam logic [APB_ADDR_W-1:0] ADDR_MIRROR_FAIL_FIRST_HI = 12'h0D4;
  localparam logic [APB_ADDR_W-1:0] ADDR_MIRROR_FAIL_LAST_LO = 12'h0D8;
  localparam logic [APB_ADDR_W-1:0] ADDR_MIRROR_FAIL_LAST_HI = 12'h0DC;
  localparam logic [APB_ADDR_W-1:0] ADDR_MIRROR_LAST_COMPARED = 12'h0E0;
  localparam logic [APB_ADDR_W-1:0] ADDR_COUNTERS = 12'h100;

  // ID: block code, major and minor version of the register map
  localparam logic [15:0] ID_BLOCK = 16'h4853;
  localparam logic [7:0] ID_MAJOR = 8'd1;
  localparam logic [7:0] ID_MINOR = 8'd1;
  localparam logic [APB_DATA_W-1:0] ID_VALUE = {ID_BLOCK, ID_MAJOR, ID_MINOR};
  localparam logic [QTY_W-1:0] MAX_QUANTITY_RESET = 16'hFFFF;
  localparam int ACTIVITY_W = 3;
  localparam logic [ACTIVITY_W-1:0] ACTIVITY_RESET = 3'b111;

  // Table commands
  localparam logic [1:0] CMD_READ = 2'd1;
  localparam logic [1:0] CMD_WRITE = 2'd2;

  // 64-bit read-only pairs: next sequence, journal commit, then counters
  localparam int NUM_COUNTERS = 13;
  localparam int NUM_PAIRS = NUM_COUNTERS + 2;
  localparam int PAIR_NEXT_SEQ = 0;
  localparam int PAIR_JRN_COMMIT = 1;
  localparam int PAIR_COUNTER = 2;

  localparam int SESS_WORDS = SESSION_ENTRY_W / APB_DATA_W;
  localparam int JRN_BASE_LO_W = APB_DATA_W - 12;
  localparam int JRN_BASE_HI_W = AXI_ADDR_W - APB_DATA_W;
  localparam int INFO_W = 14;
  localparam logic [MAX_LANES-1:0] LANES_PRESENT = MAX_LANES'((1 << NUM_LANES) - 1);

  // Port and lane counter groups at 0x200 and above
  localparam int PORT_VALUES = 4;
  localparam int LANE_VALUES = 6;
  localparam int LANE_ENTRIES = 8;
  localparam logic [APB_ADDR_W-1:0] ADDR_PORT_GROUP = 12'h200;
  localparam logic [APB_ADDR_W-1:0] ADDR_LANE_GROUP = 12'h400;
  localparam int PORT_STRIDE = 32;
  localparam int LANE_STRIDE = 64;

  // ==========================================================================
  // Declarations
  // ==========================================================================

  // Transfer
  logic                        start;
  logic                        busy_q;
  logic                        ready_q;
  logic [      APB_DATA_W-1:0] prdata_q;
  logic                        pslverr_q;
  logic [      APB_DATA_W-1:0] write_mask;
  logic                        do_write;
  logic                        do_read;
  logic                        group_hit;
  logic                        stage_start;
  logic                        stage_q;
  logic [      APB_ADDR_W-4:0] stage_pair_q;
  logic                        stage_mapped_q;
  logic                        write_mapped;
  logic [      APB_DATA_W-1:0] read_value;
  logic                        refuse;
  logic                        stopped;
  logic                        kill_refused;

  // Settings
  logic                        run_q;
  logic [       NUM_PORTS-1:0] port_enable_q;
  logic [       MAX_LANES-1:0] lane_enable_q;
  logic [          HOLD_W-1:0] hold_window_q;
  logic [           QTY_W-1:0] max_quantity_q;
  logic [      ACTIVITY_W-1:0] activity_q;
  logic [      APB_DATA_W-1:0] seq_base_lo_q;
  logic [      APB_DATA_W-1:0] seq_base_hi_q;
  logic                        seq_base_load_q;
  logic [   JRN_BASE_LO_W-1:0] jrn_base_lo_q;
  logic [   JRN_BASE_HI_W-1:0] jrn_base_hi_q;
  logic [JRN_PAGES_LOG2_W-1:0] jrn_pages_log2_q;
  logic [                15:0] jrn_idle_flush_q;
  logic [      APB_DATA_W-1:0] jrn_consumer_lo_q;
  logic [           SEQ_W-1:0] jrn_consumer_q;
  logic                        jrn_retry_q;
  logic                        consumer_load_q;
  logic                        kill_write;
  logic [       NUM_PORTS-1:0] kill_req_q;
  logic [       NUM_PORTS-1:0] kill_req_next;
  logic [       SESSION_W-1:0] kill_session_q;

  // Mirror settings
  logic [                 1:0] mirror_mode_q;
  logic                        mirror_quiet_q;
  logic [MIR_INTERVAL_LOG2_W-1:0] mirror_interval_q;
  logic [      MIR_IDLE_W-1:0] mirror_idle_q;
  logic                        mirror_detach_q;
  logic                        mirror_failover_q;
  logic [      APB_DATA_W-1:0] mirror_ctrl_value;
  logic                        mirror_refused;
  logic [      APB_DATA_W-1:0] mirror_status;

  // Table windows
  logic [       SESSION_W-1:0] sess_index_q;
  logic [      APB_DATA_W-1:0] sess_data_q       [  SESS_WORDS];
  logic [                 2:0] sess_flags_q;
  logic                        sess_ack_any;
  logic [      SESS_WORDS-1:0] sess_data_write;
  logic [         INSTR_W-1:0] instr_index_q;
  logic [         PRICE_W-1:0] instr_base_q;
  logic [         PRICE_W-1:0] instr_ref_q;
  logic [          INFO_W-1:0] instr_info_q;
  logic [                 1:0] instr_links_q;
  logic [         INSTR_W-1:0] instr_leg0_q;
  logic [         INSTR_W-1:0] instr_leg1_q;
  logic [                 3:0] instr_status_q;
  logic                        instr_ack;
  logic                        instr_refused;
  logic                        instr_error;

  // Counters and latched halves
  logic [                63:0] count_value       [NUM_COUNTERS];
  logic                        low_read;
  logic [      APB_DATA_W-1:0] hi_latch_q;
  logic [      APB_ADDR_W-4:0] latch_pair_q;
  logic                        latch_valid_q;

  // Port and lane counter groups
  logic [                63:0] port_value        [   NUM_PORTS] [ PORT_VALUES];
  logic [                63:0] lane_value        [   MAX_LANES] [LANE_ENTRIES];

  // ==========================================================================
  // Transfer control
  // ==========================================================================

  // A write below the counter groups is decoded in its setup cycle and
  // completes without a wait state, unless it is a table command, which
  // waits for the table. Every other transfer registers its address in the
  // setup cycle and is answered after one wait state, which keeps the read
  // mux off the APB inputs.
  assign start = apb.psel && !ready_q && !busy_q;
  assign do_write = start && apb.pwrite;
  assign do_read = start && !apb.pwrite;
  assign group_hit = apb.paddr[APB_ADDR_W-1:9] != '0;
  assign stage_start = do_read || (do_write && group_hit);

  always_comb begin
    for (int b = 0; b < 4; b++) begin
      write_mask[b*8+:8] = {8{apb.pstrb[b]}};
    end
  end

  assign stopped = !run_q && cfg.seq_idle && cfg.router_idle && cfg.merger_idle && (&cfg.port_idle)
      && cfg.mir_idle_state && cfg.digest_idle;

  // Written value, byte strobes merged over the current contents. Each
  // register merges over its own value, which keeps a mux of every
  // register off the write path.
  function automatic logic [APB_DATA_W-1:0] merged(logic [APB_DATA_W-1:0] current);
    return (current & ~write_mask) | (apb.pwdata & write_mask);
  endfunction

  // Table command written this cycle
  logic [1:0] command;
  logic       sess_start;
  logic       instr_start;

  assign command = apb.pwdata[1:0] & write_mask[1:0];
  assign sess_start = do_write && (apb.paddr == ADDR_SESS_CMD) &&
      ((command == CMD_READ) || (command == CMD_WRITE));
  assign instr_start = do_write && (apb.paddr == ADDR_INSTR_CMD) &&
      ((command == CMD_READ) || ((command == CMD_WRITE) && stopped));

  // Refused writes complete with an error and change nothing. The router
  // refuses instrument writes of its own with the acknowledge. A standby
  // refuses kills, because an injected kill would exist on it alone.
  assign write_mapped = register_mapped(apb.paddr);
  assign instr_refused = do_write && (apb.paddr == ADDR_INSTR_CMD) && (command == CMD_WRITE) &&
      !stopped;
  assign kill_refused = (kill_req_q != '0) || (mirror_mode_q == MIR_STANDBY);
  assign refuse = !write_mapped || instr_refused || mirror_refused ||
      (do_write && (apb.paddr == ADDR_KILL_SESSION) && kill_refused);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      busy_q    <= 1'b0;
      ready_q   <= 1'b0;
      pslverr_q <= 1'b0;
    end else begin
      if (do_write && !sess_start && !instr_start && !group_hit) begin
        ready_q   <= 1'b1;
        pslverr_q <= refuse;
      end else if (stage_q) begin
        ready_q   <= 1'b1;
        pslverr_q <= !stage_mapped_q;
      end else if (busy_q && (sess_ack_any || instr_ack)) begin
        ready_q   <= 1'b1;
        pslverr_q <= instr_ack && instr_error;
      end else if (ready_q && apb.psel && apb.penable) begin
        ready_q <= 1'b0;
      end
      if (sess_start || instr_start || stage_start) begin
        busy_q <= 1'b1;
      end else if (busy_q && (sess_ack_any || instr_ack || stage_q)) begin
        busy_q <= 1'b0;
      end
    end
  end

  // Wait state
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      stage_q <= 1'b0;
    end else if (stage_q || stage_start) begin
      stage_q <= stage_start;
    end
  end

  // Writes at 0x200 and above pass the same stage, and leave the read data
  // as it was
  always_ff @(posedge clk) begin
    if (stage_q && !apb.pwrite) begin
      prdata_q <= read_value;
    end
  end

  assign apb.pready  = rst_n && ready_q;
  assign apb.prdata  = prdata_q;
  assign apb.pslverr = rst_n && pslverr_q && ready_q;

  // ==========================================================================
  // Read decode
  // ==========================================================================

  // Engine pairs: next sequence, journal commit and the engine counters
  function automatic logic engine_pair(logic [APB_ADDR_W-1:0] addr);
    return (addr[1:0] == 2'd0) &&
        (((addr >= ADDR_COUNTERS) && (addr < ADDR_COUNTERS + APB_ADDR_W'(NUM_COUNTERS * 8))) ||
         (addr[APB_ADDR_W-1:3] == ADDR_NEXT_SEQ_LO[APB_ADDR_W-1:3]) ||
         (addr[APB_ADDR_W-1:3] == ADDR_JRN_COMMIT_LO[APB_ADDR_W-1:3]));
  endfunction

  // Every address below the counter groups that the map holds
  function automatic logic register_mapped(logic [APB_ADDR_W-1:0] addr);
    case (addr)
      ADDR_ID, ADDR_CTRL, ADDR_STATUS, ADDR_PORT_ENABLE, ADDR_LANE_ENABLE, ADDR_HOLD_WINDOW,
      ADDR_MAX_QUANTITY, ADDR_ACTIVITY, ADDR_SEQ_BASE_LO, ADDR_SEQ_BASE_HI, ADDR_JRN_BASE_LO,
      ADDR_JRN_BASE_HI, ADDR_JRN_PAGES_LOG2, ADDR_JRN_IDLE_FLUSH, ADDR_JRN_CONSUMER_LO,
      ADDR_JRN_CONSUMER_HI, ADDR_JRN_STATUS, ADDR_JRN_RETRY, ADDR_KILL_SESSION, ADDR_SESS_INDEX,
      ADDR_SESS_DATA0, ADDR_SESS_DATA1, ADDR_SESS_DATA2, ADDR_SESS_DATA3, ADDR_SESS_FLAGS,
      ADDR_SESS_CMD, ADDR_INSTR_INDEX, ADDR_INSTR_BASE, ADDR_INSTR_REF, ADDR_INSTR_INFO,
      ADDR_INSTR_CMD, ADDR_INSTR_LEGS, ADDR_INSTR_STATUS, ADDR_MIRROR_CTRL, ADDR_MIRROR_IDLE,
      ADDR_MIRROR_STATUS, ADDR_MIRROR_FAIL_INTERVAL, ADDR_MIRROR_FAIL_FIRST_LO,
      ADDR_MIRROR_FAIL_FIRST_HI, ADDR_MIRROR_FAIL_LAST_LO, ADDR_MIRROR_FAIL_LAST_HI,
      ADDR_MIRROR_LAST_COMPARED:
      return 1'b1;
      default: return engine_pair(addr);
    endcase
  endfunction

  // ==========================================================================
  // Read select
  // ==========================================================================

  // The address is decoded in the setup cycle into one select flop for
  // each source, and the wait state only ORs the selected sources. A decode
  // from a registered address in the wait state fanned its few address
  // flops out to every mux bit and missed the clock.
  localparam int PORT_SOURCES = NUM_PORTS * PORT_VALUES;
  localparam int LANE_SOURCES = MAX_LANES * LANE_VALUES;
  localparam int SOURCE_PORTS = NUM_PAIRS;
  localparam int SOURCE_LANES = SOURCE_PORTS + PORT_SOURCES;
  localparam int NUM_SOURCES = SOURCE_LANES + LANE_SOURCES;
  localparam int NUM_READS = 38;

  // Address of each 64-bit source
  function automatic logic [APB_ADDR_W-1:0] source_address(int source);
    if (source == PAIR_NEXT_SEQ) begin
      return ADDR_NEXT_SEQ_LO;
    end else if (source == PAIR_JRN_COMMIT) begin
      return ADDR_JRN_COMMIT_LO;
    end else if (source < SOURCE_PORTS) begin
      return ADDR_COUNTERS + APB_ADDR_W'(8 * (source - PAIR_COUNTER));
    end else if (source < SOURCE_LANES) begin
      return ADDR_PORT_GROUP + APB_ADDR_W'(PORT_STRIDE * ((source - SOURCE_PORTS) / PORT_VALUES))
          + APB_ADDR_W'(8 * ((source - SOURCE_PORTS) % PORT_VALUES));
    end else begin
      return ADDR_LANE_GROUP + APB_ADDR_W'(LANE_STRIDE * ((source - SOURCE_LANES) / LANE_VALUES))
          + APB_ADDR_W'(8 * ((source - SOURCE_LANES) % LANE_VALUES));
    end
  endfunction

  // Readable registers, in the order of register_value
  localparam logic [APB_ADDR_W-1:0] READ_ADDRESS[NUM_READS] = '{
      ADDR_ID,
      ADDR_CTRL,
      ADDR_STATUS,
      ADDR_PORT_ENABLE,
      ADDR_LANE_ENABLE,
      ADDR_HOLD_WINDOW,
      ADDR_MAX_QUANTITY,
      ADDR_ACTIVITY,
      ADDR_SEQ_BASE_LO,
      ADDR_SEQ_BASE_HI,
      ADDR_JRN_BASE_LO,
      ADDR_JRN_BASE_HI,
      ADDR_JRN_PAGES_LOG2,
      ADDR_JRN_IDLE_FLUSH,
      ADDR_JRN_CONSUMER_LO,
      ADDR_JRN_CONSUMER_HI,
      ADDR_JRN_STATUS,
      ADDR_SESS_INDEX,
      ADDR_SESS_DATA0,
      ADDR_SESS_DATA1,
      ADDR_SESS_DATA2,
      ADDR_SESS_DATA3,
      ADDR_SESS_FLAGS,
      ADDR_INSTR_INDEX,
      ADDR_INSTR_BASE,
      ADDR_INSTR_REF,
      ADDR_INSTR_INFO,
      ADDR_INSTR_LEGS,
      ADDR_INSTR_STATUS,
      ADDR_MIRROR_CTRL,
      ADDR_MIRROR_IDLE,
      ADDR_MIRROR_STATUS,
      ADDR_MIRROR_FAIL_INTERVAL,
      ADDR_MIRROR_FAIL_FIRST_LO,
      ADDR_MIRROR_FAIL_FIRST_HI,
      ADDR_MIRROR_FAIL_LAST_LO,
      ADDR_MIRROR_FAIL_LAST_HI,
      ADDR_MIRROR_LAST_COMPARED
  };

  logic [           63:0] source_value      [NUM_SOURCES];
  logic [NUM_SOURCES-1:0] source_hit;
  logic [NUM_SOURCES-1:0] low_select_q;
  logic [NUM_SOURCES-1:0] high_select_q;
  logic [ APB_DATA_W-1:0] register_value    [  NUM_READS];
  logic [  NUM_READS-1:0] register_hit;
  logic [  NUM_READS-1:0] register_select_q;
  logic                   setup_read;
  logic                   setup_high;
  logic                   setup_latched;
  logic                   setup_group;
  logic                   high_read_q;
  logic                   latch_read_q;
  logic                   low_read_q;
  logic [ APB_DATA_W-1:0] pick_low;
  logic [ APB_DATA_W-1:0] pick_high;
  logic [ APB_DATA_W-1:0] pick_register;

  // Setup cycle decode
  assign setup_read = !apb.pwrite;
  assign setup_high = apb.paddr[2];
  assign setup_latched = latch_valid_q && (latch_pair_q == apb.paddr[APB_ADDR_W-1:3]);
  assign setup_group = group_hit;

  for (genvar s = 0; s < NUM_SOURCES; s++) begin : g_source_hit
    localparam logic [APB_ADDR_W-1:0] ADDRESS = source_address(s);
    assign source_hit[s] = (apb.paddr[1:0] == 2'd0)
        && (apb.paddr[APB_ADDR_W-1:3] == ADDRESS[APB_ADDR_W-1:3]);
  end

  for (genvar r = 0; r < NUM_READS; r++) begin : g_register_hit
    assign register_hit[r] = apb.paddr == READ_ADDRESS[r];
  end

  // A low read also selects the high half, which the latch takes
  always_ff @(posedge clk) begin
    if (stage_start) begin
      low_select_q      <= setup_read && !setup_high ? source_hit : '0;
      high_select_q     <= setup_read && !(setup_high && setup_latched) ? source_hit : '0;
      register_select_q <= setup_read ? register_hit : '0;
      high_read_q       <= setup_read && setup_high;
      latch_read_q      <= setup_read && setup_high && setup_latched && (source_hit != '0);
      low_read_q        <= setup_read && !setup_high && (source_hit != '0);
      stage_pair_q      <= apb.paddr[APB_ADDR_W-1:3];
      stage_mapped_q    <= setup_group ? (source_hit != '0) : register_mapped(apb.paddr);
    end
  end

  // ==========================================================================
  // Read sources
  // ==========================================================================

  always_comb begin
    source_value = '{default: '0};
    source_value[PAIR_NEXT_SEQ] = cfg.next_seq;
    source_value[PAIR_JRN_COMMIT] = cfg.jrn_committed;
    for (int c = 0; c < NUM_COUNTERS; c++) begin
      source_value[PAIR_COUNTER+c] = count_value[c];
    end
    for (int p = 0; p < NUM_PORTS; p++) begin
      for (int k = 0; k < PORT_VALUES; k++) begin
        source_value[SOURCE_PORTS+p*PORT_VALUES+k] = port_value[p][k];
      end
    end
    for (int l = 0; l < MAX_LANES; l++) begin
      for (int k = 0; k < LANE_VALUES; k++) begin
        source_value[SOURCE_LANES+l*LANE_VALUES+k] = lane_value[l][k];
      end
    end
  end

  assign register_value = '{
          ID_VALUE,
          APB_DATA_W'(run_q),
          APB_DATA_W'({cfg.jrn_idle, cfg.jrn_error, stopped}),
          APB_DATA_W'(port_enable_q),
          APB_DATA_W'(lane_enable_q),
          APB_DATA_W'(hold_window_q),
          APB_DATA_W'(max_quantity_q),
          APB_DATA_W'(activity_q),
          seq_base_lo_q,
          seq_base_hi_q,
          {jrn_base_lo_q, 12'd0},
          APB_DATA_W'(jrn_base_hi_q),
          APB_DATA_W'(jrn_pages_log2_q),
          APB_DATA_W'(jrn_idle_flush_q),
          jrn_consumer_lo_q,
          jrn_consumer_q[SEQ_W-1:APB_DATA_W],
          APB_DATA_W'({cfg.jrn_failed, 3'd0, cfg.jrn_error}),
          APB_DATA_W'(sess_index_q),
          sess_data_q[0],
          sess_data_q[1],
          sess_data_q[2],
          sess_data_q[3],
          APB_DATA_W'(sess_flags_q),
          APB_DATA_W'(instr_index_q),
          instr_base_q,
          instr_ref_q,
          APB_DATA_W'({instr_links_q, instr_info_q}),
          {6'd0, instr_leg1_q, 6'd0, instr_leg0_q},
          APB_DATA_W'(instr_status_q),
          mirror_ctrl_value,
          APB_DATA_W'(mirror_idle_q),
          mirror_status,
          cfg.mir_fail_interval,
          cfg.mir_fail_first[APB_DATA_W-1:0],
          cfg.mir_fail_first[SEQ_W-1:APB_DATA_W],
          cfg.mir_fail_last[APB_DATA_W-1:0],
          cfg.mir_fail_last[SEQ_W-1:APB_DATA_W],
          cfg.mir_last_compared
      };

  assign mirror_status = APB_DATA_W'({
      cfg.mir_started,
      cfg.mir_held,
      cfg.mir_in_flight,
      cfg.mir_compared_any,
      cfg.mir_mismatch,
      cfg.mir_link_cause,
      cfg.mir_link_error
  });

  // ==========================================================================
  // Read mux
  // ==========================================================================

  always_comb begin
    pick_low = '0;
    pick_high = '0;
    pick_register = '0;
    for (int s = 0; s < NUM_SOURCES; s++) begin
      pick_low = pick_low | ({APB_DATA_W{low_select_q[s]}} & source_value[s][APB_DATA_W-1:0]);
      pick_high = pick_high | ({APB_DATA_W{high_select_q[s]}} & source_value[s][2*APB_DATA_W-1:APB_DATA_W]);
    end
    for (int r = 0; r < NUM_READS; r++) begin
      pick_register = pick_register | ({APB_DATA_W{register_select_q[r]}} & register_value[r]);
    end
  end

  assign read_value = pick_low | pick_register | (high_read_q ? pick_high : '0)
      | (latch_read_q ? hi_latch_q : '0);

  // Reading a low half latches its high half, for one pair at a time
  assign low_read = stage_q && low_read_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      latch_valid_q <= 1'b0;
    end else if (low_read && !latch_valid_q) begin
      latch_valid_q <= 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (low_read) begin
      hi_latch_q   <= pick_high;
      latch_pair_q <= stage_pair_q;
    end
  end

  // ==========================================================================
  // Settings
  // ==========================================================================

  // Of these registers none can refuse a write at its own address, so they
  // skip the refuse term and its full address decode.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      run_q             <= 1'b0;
      port_enable_q     <= '0;
      lane_enable_q     <= '0;
      hold_window_q     <= '0;
      max_quantity_q    <= MAX_QUANTITY_RESET;
      activity_q        <= ACTIVITY_RESET;
      seq_base_lo_q     <= '0;
      seq_base_hi_q     <= '0;
      jrn_base_lo_q     <= '0;
      jrn_base_hi_q     <= '0;
      jrn_pages_log2_q  <= '0;
      jrn_idle_flush_q  <= 16'd64;
      jrn_consumer_lo_q <= '0;
      jrn_consumer_q    <= '0;
    end else if (do_write) begin
      case (apb.paddr)
        ADDR_CTRL: run_q <= 1'(merged(APB_DATA_W'(run_q)));
        ADDR_PORT_ENABLE: port_enable_q <= NUM_PORTS'(merged(APB_DATA_W'(port_enable_q)));
        ADDR_LANE_ENABLE:
        lane_enable_q <= MAX_LANES'(merged(APB_DATA_W'(lane_enable_q))) & LANES_PRESENT;
        ADDR_HOLD_WINDOW: hold_window_q <= HOLD_W'(merged(APB_DATA_W'(hold_window_q)));
        ADDR_MAX_QUANTITY: max_quantity_q <= QTY_W'(merged(APB_DATA_W'(max_quantity_q)));
        ADDR_ACTIVITY: activity_q <= ACTIVITY_W'(merged(APB_DATA_W'(activity_q)));
        ADDR_SEQ_BASE_LO: seq_base_lo_q <= merged(seq_base_lo_q);
        ADDR_SEQ_BASE_HI: seq_base_hi_q <= merged(seq_base_hi_q);
        ADDR_JRN_BASE_LO: jrn_base_lo_q <= JRN_BASE_LO_W'(merged({jrn_base_lo_q, 12'd0}) >> 12);
        ADDR_JRN_BASE_HI: jrn_base_hi_q <= JRN_BASE_HI_W'(merged(APB_DATA_W'(jrn_base_hi_q)));
        ADDR_JRN_PAGES_LOG2:
        jrn_pages_log2_q <= JRN_PAGES_LOG2_W'(merged(APB_DATA_W'(jrn_pages_log2_q)));
        ADDR_JRN_IDLE_FLUSH: jrn_idle_flush_q <= 16'(merged(APB_DATA_W'(jrn_idle_flush_q)));
        ADDR_JRN_CONSUMER_LO: jrn_consumer_lo_q <= merged(jrn_consumer_lo_q);
        ADDR_JRN_CONSUMER_HI:
        jrn_consumer_q <= {merged(jrn_consumer_q[SEQ_W-1:APB_DATA_W]), jrn_consumer_lo_q};
        default: ;
      endcase
    end
  end

  // Pulses
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      seq_base_load_q <= 1'b0;
      jrn_retry_q     <= 1'b0;
    end else if (do_write || seq_base_load_q || jrn_retry_q) begin
      seq_base_load_q <= do_write && (apb.paddr == ADDR_SEQ_BASE_HI) && stopped;
      jrn_retry_q     <= do_write && (apb.paddr == ADDR_JRN_RETRY) && apb.pwdata[0] && apb.pstrb[0];
    end
  end

  // Consumer pointer load. It is held until a cycle in which the journal
  // clock runs, which is the journal enable or a buffered record, so a
  // write made while the journal sleeps is taken when it wakes.
  logic consumer_write;
  logic journal_awake;

  assign consumer_write = do_write && (apb.paddr == ADDR_JRN_CONSUMER_HI);
  assign journal_awake  = activity_q[0] || !cfg.jrn_idle;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      consumer_load_q <= 1'b0;
    end else if (consumer_write || (consumer_load_q && journal_awake)) begin
      consumer_load_q <= consumer_write;
    end
  end

  // Kill requests, one at a time, each held until its port acknowledges.
  // The request word loads as a whole, so its flops share one clock gate.
  // At this address the refuse term reduces to a pending request and the
  // write image is zero, which keeps the full address decode and the write
  // merge off the request flops.
  logic [SESSION_W-1:0] kill_value;

  assign kill_write = do_write && (apb.paddr == ADDR_KILL_SESSION) && !kill_refused;
  assign kill_value = apb.pwdata[SESSION_W-1:0] & write_mask[SESSION_W-1:0];

  always_comb begin
    kill_req_next = kill_req_q & ~cfg.kill_ack;
    if (kill_write) begin
      kill_req_next[kill_value[SESSION_W-1:LOCAL_SESSION_W]] = 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      kill_req_q <= '0;
    end else if (kill_write || ((kill_req_q & cfg.kill_ack) != '0)) begin
      kill_req_q <= kill_req_next;
    end
  end

  always_ff @(posedge clk) begin
    if (kill_write) begin
      kill_session_q <= kill_value;
    end
  end

  assign cfg.run               = run_q;
  assign cfg.port_enable       = port_enable_q;
  assign cfg.lane_enable       = lane_enable_q;
  assign cfg.hold_window       = hold_window_q;
  assign cfg.seq_base          = {seq_base_hi_q, seq_base_lo_q};
  assign cfg.seq_base_load     = seq_base_load_q;
  assign cfg.max_quantity      = max_quantity_q;
  assign cfg.jrn_base          = {jrn_base_hi_q, jrn_base_lo_q, 12'd0};
  assign cfg.jrn_pages_log2    = jrn_pages_log2_q;
  assign cfg.jrn_idle_flush    = jrn_idle_flush_q;
  assign cfg.mir_mode          = mirror_mode_q;
  assign cfg.mir_quiet         = mirror_quiet_q;
  assign cfg.mir_interval      = mirror_interval_q;
  assign cfg.mir_idle          = mirror_idle_q;
  assign cfg.mir_detach        = mirror_detach_q;
  assign cfg.mir_failover      = mirror_failover_q;
  assign cfg.jrn_consumer      = jrn_consumer_q;
  assign cfg.jrn_consumer_load = consumer_load_q;
  assign cfg.jrn_retry         = jrn_retry_q;
  assign cfg.kill_req          = kill_req_q;
  assign cfg.kill_session      = kill_session_q;
  assign cfg.journal_enable    = activity_q[0];
  assign cfg.report_enable     = activity_q[1];
  assign cfg.md_enable         = activity_q[2];

  // ==========================================================================
  // Mirror settings
  // ==========================================================================

  hsm_csr_mirror u_mirror (
      .clk       (clk),
      .rst_n     (rst_n),
      .ctrl_write(do_write && (apb.paddr == ADDR_MIRROR_CTRL)),
      .idle_write(do_write && (apb.paddr == ADDR_MIRROR_IDLE)),
      .wdata     (apb.pwdata),
      .write_mask(write_mask),
      .run       (run_q),
      .stopped   (stopped),
      .started   (cfg.mir_started),
      .in_flight (cfg.mir_in_flight),
      .mode_q    (mirror_mode_q),
      .quiet_q   (mirror_quiet_q),
      .interval_q(mirror_interval_q),
      .idle_q    (mirror_idle_q),
      .detach_q  (mirror_detach_q),
      .failover_q(mirror_failover_q),
      .ctrl_value(mirror_ctrl_value),
      .refused   (mirror_refused)
  );

  // ==========================================================================
  // Table windows
  // ==========================================================================

  for (genvar w = 0; w < SESS_WORDS; w++) begin : g_sess_data_write
    assign sess_data_write[w] = do_write && (apb.paddr == ADDR_SESS_DATA0 + APB_ADDR_W'(4 * w));
  end

  hsm_csr_tables #(
      .SESS_WORDS(SESS_WORDS),
      .INFO_W    (INFO_W)
  ) u_tables (
      .clk              (clk),
      .rst_n            (rst_n),
      .wdata            (apb.pwdata),
      .write_mask       (write_mask),
      .busy             (busy_q),
      .command_write    (command == CMD_WRITE),
      .sess_start       (sess_start),
      .sess_index_write (do_write && (apb.paddr == ADDR_SESS_INDEX)),
      .sess_data_write  (sess_data_write),
      .sess_flags_write (do_write && (apb.paddr == ADDR_SESS_FLAGS)),
      .instr_start      (instr_start),
      .instr_index_write(do_write && (apb.paddr == ADDR_INSTR_INDEX)),
      .instr_base_write (do_write && (apb.paddr == ADDR_INSTR_BASE)),
      .instr_ref_write  (do_write && (apb.paddr == ADDR_INSTR_REF)),
      .instr_info_write (do_write && (apb.paddr == ADDR_INSTR_INFO)),
      .instr_legs_write (do_write && (apb.paddr == ADDR_INSTR_LEGS)),
      .instr_refused    (instr_refused),
      .instr_outcome    (cfg.instr_status),
      .session_tables   (session_tables),
      .instr_table      (instr_table),
      .sess_ack_any     (sess_ack_any),
      .instr_ack        (instr_ack),
      .instr_error      (instr_error),
      .sess_index_q     (sess_index_q),
      .sess_data_q      (sess_data_q),
      .sess_flags_q     (sess_flags_q),
      .instr_index_q    (instr_index_q),
      .instr_base_q     (instr_base_q),
      .instr_ref_q      (instr_ref_q),
      .instr_info_q     (instr_info_q),
      .instr_links_q    (instr_links_q),
      .instr_leg0_q     (instr_leg0_q),
      .instr_leg1_q     (instr_leg1_q),
      .instr_status_q   (instr_status_q)
  );

  // ==========================================================================
  // Counters
  // ==========================================================================

  hsm_csr_counters #(
      .NUM_LANES   (NUM_LANES),
      .LANE_SLOTS  (LANE_SLOTS),
      .NUM_COUNTERS(NUM_COUNTERS),
      .PORT_VALUES (PORT_VALUES),
      .LANE_ENTRIES(LANE_ENTRIES)
  ) u_counters (
      .clk        (clk),
      .rst_n      (rst_n),
      .stat       (stat),
      .count_value(count_value),
      .port_value (port_value),
      .lane_value (lane_value)
  );

  logic unused_inputs;
  assign unused_inputs = ^{apb.pprot, apb.penable};

endmodule
