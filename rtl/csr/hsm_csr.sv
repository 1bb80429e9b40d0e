// ============================================================================
// hsm_csr.sv : APB4 registers, table windows and counters
// ============================================================================

module hsm_csr
  import hsm_pkg::*;
#(
    parameter int NUM_LANES = FULL_LANES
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
  localparam logic [APB_ADDR_W-1:0] ADDR_COUNTERS = 12'h100;

  localparam logic [APB_DATA_W-1:0] ID_VALUE = 32'h4853_4D45;
  localparam logic [QTY_W-1:0] MAX_QUANTITY_RESET = 16'hFFFF;

  // Table commands
  localparam logic [1:0] CMD_READ = 2'd1;
  localparam logic [1:0] CMD_WRITE = 2'd2;

  // 64-bit read-only pairs: next sequence, journal commit, then counters
  localparam int NUM_COUNTERS = 8;
  localparam int NUM_PAIRS = NUM_COUNTERS + 2;
  localparam int PAIR_W = $clog2(NUM_PAIRS);
  localparam int PAIR_SLOTS = 1 << PAIR_W;
  localparam int PAIR_NEXT_SEQ = 0;
  localparam int PAIR_JRN_COMMIT = 1;
  localparam int PAIR_COUNTER = 2;

  localparam int SESS_WORDS = SESSION_ENTRY_W / APB_DATA_W;
  localparam int SESS_TABLE_W = SESSION_ENTRY_W + $bits(session_flags_t);
  localparam int INSTR_TABLE_W = INSTR_ENTRY_W + 1;
  localparam int JRN_BASE_LO_W = APB_DATA_W - 12;
  localparam int JRN_BASE_HI_W = AXI_ADDR_W - APB_DATA_W;
  localparam int INFO_W = 13;
  localparam logic [MAX_LANES-1:0] LANES_PRESENT = MAX_LANES'((1 << NUM_LANES) - 1);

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
  logic                        mapped;
  logic [      APB_DATA_W-1:0] read_value;
  logic [      APB_DATA_W-1:0] write_image;
  logic                        refuse;
  logic                        stopped;

  // Settings
  logic                        run_q;
  logic [       NUM_PORTS-1:0] port_enable_q;
  logic [       MAX_LANES-1:0] lane_enable_q;
  logic [          HOLD_W-1:0] hold_window_q;
  logic [           QTY_W-1:0] max_quantity_q;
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
  logic [       NUM_PORTS-1:0] kill_req_q;
  logic [       SESSION_W-1:0] kill_session_q;

  // Table windows
  logic [       SESSION_W-1:0] sess_index_q;
  logic [      APB_DATA_W-1:0] sess_data_q       [  SESS_WORDS];
  logic [                 2:0] sess_flags_q;
  logic                        sess_req_q;
  logic                        sess_write_q;
  logic [       NUM_PORTS-1:0] sess_req_port;
  logic [       NUM_PORTS-1:0] sess_ack;
  logic [    SESS_TABLE_W-1:0] sess_rdata        [   NUM_PORTS];
  logic                        sess_ack_any;
  logic [    SESS_TABLE_W-1:0] sess_wdata;
  logic [         INSTR_W-1:0] instr_index_q;
  logic [         PRICE_W-1:0] instr_base_q;
  logic [         PRICE_W-1:0] instr_ref_q;
  logic [          INFO_W-1:0] instr_info_q;
  logic                        instr_req_q;
  logic                        instr_write_q;
  logic [   INSTR_TABLE_W-1:0] instr_rdata;

  // Counters and latched halves
  logic [    NUM_COUNTERS-1:0] count_event;
  logic [    NUM_COUNTERS-1:0] count_event_q;
  logic [      APB_DATA_W-1:0] count_lo          [NUM_COUNTERS];
  logic [      APB_DATA_W-1:0] count_hi          [NUM_COUNTERS];
  logic [      APB_DATA_W-1:0] pair_lo           [  PAIR_SLOTS];
  logic [      APB_DATA_W-1:0] pair_hi           [  PAIR_SLOTS];
  logic                        pair_hit;
  logic                        pair_high;
  logic [          PAIR_W-1:0] pair_index;
  logic [      APB_DATA_W-1:0] pair_hi_now;
  logic [      APB_DATA_W-1:0] hi_latch_q;
  logic [          PAIR_W-1:0] latch_pair_q;
  logic                        latch_valid_q;

  // ==========================================================================
  // Transfer control
  // ==========================================================================

  // A transfer is decoded in its setup cycle and answered without wait
  // states, except a table command, which waits for the table acknowledge.
  assign start = apb.psel && !ready_q && !busy_q;
  assign do_write = start && apb.pwrite;
  assign do_read = start && !apb.pwrite;

  always_comb begin
    for (int b = 0; b < 4; b++) begin
      write_mask[b*8+:8] = {8{apb.pstrb[b]}};
    end
  end

  assign stopped = !run_q && cfg.seq_idle && cfg.router_idle && cfg.merger_idle && (&cfg.port_idle);

  // Written value, byte strobes merged over the current contents
  logic [APB_DATA_W-1:0] merged;

  assign merged = (write_image & ~write_mask) | (apb.pwdata & write_mask);

  // Table command written this cycle
  logic [1:0] command;
  logic       sess_start;
  logic       instr_start;

  assign command = apb.pwdata[1:0] & write_mask[1:0];
  assign sess_start = do_write && (apb.paddr == ADDR_SESS_CMD) &&
      ((command == CMD_READ) || (command == CMD_WRITE));
  assign instr_start = do_write && (apb.paddr == ADDR_INSTR_CMD) &&
      ((command == CMD_READ) || ((command == CMD_WRITE) && stopped));

  // Refused writes complete with an error and change nothing
  assign refuse = !mapped ||
      (do_write && (apb.paddr == ADDR_INSTR_CMD) && (command == CMD_WRITE) && !stopped) ||
      (do_write && (apb.paddr == ADDR_KILL_SESSION) && (kill_req_q != '0));

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      busy_q    <= 1'b0;
      ready_q   <= 1'b0;
      pslverr_q <= 1'b0;
    end else begin
      if (start && !sess_start && !instr_start) begin
        ready_q   <= 1'b1;
        pslverr_q <= refuse;
      end else if (busy_q && (sess_ack_any || instr_table.ack)) begin
        ready_q   <= 1'b1;
        pslverr_q <= 1'b0;
      end else if (ready_q && apb.psel && apb.penable) begin
        ready_q <= 1'b0;
      end
      if (sess_start || instr_start) begin
        busy_q <= 1'b1;
      end else if (busy_q && (sess_ack_any || instr_table.ack)) begin
        busy_q <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (do_read) begin
      prdata_q <= mapped ? read_value : '0;
    end else if (do_write) begin
      prdata_q <= '0;
    end
  end

  assign apb.pready = ready_q;
  assign apb.prdata = prdata_q;
  assign apb.pslverr = pslverr_q && ready_q;

  // ==========================================================================
  // Read decode
  // ==========================================================================

  assign pair_hit = (apb.paddr[1:0] == 2'd0) &&
      (((apb.paddr >= ADDR_COUNTERS) &&
        (apb.paddr < ADDR_COUNTERS + APB_ADDR_W'(NUM_COUNTERS * 8))) ||
       (apb.paddr[APB_ADDR_W-1:3] == ADDR_NEXT_SEQ_LO[APB_ADDR_W-1:3]) ||
       (apb.paddr[APB_ADDR_W-1:3] == ADDR_JRN_COMMIT_LO[APB_ADDR_W-1:3]));
  assign pair_high = apb.paddr[2];

  always_comb begin
    pair_index = PAIR_W'(PAIR_COUNTER) + PAIR_W'(apb.paddr[5:3]);
    if (apb.paddr[APB_ADDR_W-1:3] == ADDR_NEXT_SEQ_LO[APB_ADDR_W-1:3]) begin
      pair_index = PAIR_W'(PAIR_NEXT_SEQ);
    end else if (apb.paddr[APB_ADDR_W-1:3] == ADDR_JRN_COMMIT_LO[APB_ADDR_W-1:3]) begin
      pair_index = PAIR_W'(PAIR_JRN_COMMIT);
    end
  end

  // Unused slots read as zero, so a decode slip cannot reach past the array
  always_comb begin
    pair_lo                  = '{default: '0};
    pair_hi                  = '{default: '0};
    pair_lo[PAIR_NEXT_SEQ]   = cfg.next_seq[APB_DATA_W-1:0];
    pair_hi[PAIR_NEXT_SEQ]   = cfg.next_seq[SEQ_W-1:APB_DATA_W];
    pair_lo[PAIR_JRN_COMMIT] = cfg.jrn_committed[APB_DATA_W-1:0];
    pair_hi[PAIR_JRN_COMMIT] = cfg.jrn_committed[SEQ_W-1:APB_DATA_W];
    for (int c = 0; c < NUM_COUNTERS; c++) begin
      pair_lo[PAIR_COUNTER+c] = count_lo[c];
      pair_hi[PAIR_COUNTER+c] = count_hi[c];
    end
  end

  assign pair_hi_now = pair_hi[pair_index];

  always_comb begin
    mapped     = 1'b1;
    read_value = '0;
    if (pair_hit) begin
      if (!pair_high) begin
        read_value = pair_lo[pair_index];
      end else if (latch_valid_q && (latch_pair_q == pair_index)) begin
        read_value = hi_latch_q;
      end else begin
        read_value = pair_hi_now;
      end
    end else begin
      case (apb.paddr)
        ADDR_ID: read_value = ID_VALUE;
        ADDR_CTRL: read_value = APB_DATA_W'(run_q);
        ADDR_STATUS: read_value = APB_DATA_W'({cfg.jrn_error, stopped});
        ADDR_PORT_ENABLE: read_value = APB_DATA_W'(port_enable_q);
        ADDR_LANE_ENABLE: read_value = APB_DATA_W'(lane_enable_q);
        ADDR_HOLD_WINDOW: read_value = APB_DATA_W'(hold_window_q);
        ADDR_MAX_QUANTITY: read_value = APB_DATA_W'(max_quantity_q);
        ADDR_SEQ_BASE_LO: read_value = seq_base_lo_q;
        ADDR_SEQ_BASE_HI: read_value = seq_base_hi_q;
        ADDR_JRN_BASE_LO: read_value = {jrn_base_lo_q, 12'd0};
        ADDR_JRN_BASE_HI: read_value = APB_DATA_W'(jrn_base_hi_q);
        ADDR_JRN_PAGES_LOG2: read_value = APB_DATA_W'(jrn_pages_log2_q);
        ADDR_JRN_IDLE_FLUSH: read_value = APB_DATA_W'(jrn_idle_flush_q);
        ADDR_JRN_CONSUMER_LO: read_value = jrn_consumer_lo_q;
        ADDR_JRN_CONSUMER_HI: read_value = jrn_consumer_q[SEQ_W-1:APB_DATA_W];
        ADDR_JRN_STATUS: read_value = APB_DATA_W'({cfg.jrn_failed, 3'd0, cfg.jrn_error});
        ADDR_SESS_INDEX: read_value = APB_DATA_W'(sess_index_q);
        ADDR_SESS_DATA0: read_value = sess_data_q[0];
        ADDR_SESS_DATA1: read_value = sess_data_q[1];
        ADDR_SESS_DATA2: read_value = sess_data_q[2];
        ADDR_SESS_DATA3: read_value = sess_data_q[3];
        ADDR_SESS_FLAGS: read_value = APB_DATA_W'(sess_flags_q);
        ADDR_INSTR_INDEX: read_value = APB_DATA_W'(instr_index_q);
        ADDR_INSTR_BASE: read_value = instr_base_q;
        ADDR_INSTR_REF: read_value = instr_ref_q;
        ADDR_INSTR_INFO: read_value = APB_DATA_W'(instr_info_q);
        ADDR_JRN_RETRY, ADDR_KILL_SESSION, ADDR_SESS_CMD, ADDR_INSTR_CMD: read_value = '0;
        default: mapped = 1'b0;
      endcase
    end
  end

  // Writable registers only. The merge takes its old bytes from here rather
  // than from the read mux, to keep the 64-bit pairs off the write path.
  always_comb begin
    write_image = '0;
    case (apb.paddr)
      ADDR_CTRL: write_image = APB_DATA_W'(run_q);
      ADDR_PORT_ENABLE: write_image = APB_DATA_W'(port_enable_q);
      ADDR_LANE_ENABLE: write_image = APB_DATA_W'(lane_enable_q);
      ADDR_HOLD_WINDOW: write_image = APB_DATA_W'(hold_window_q);
      ADDR_MAX_QUANTITY: write_image = APB_DATA_W'(max_quantity_q);
      ADDR_SEQ_BASE_LO: write_image = seq_base_lo_q;
      ADDR_SEQ_BASE_HI: write_image = seq_base_hi_q;
      ADDR_JRN_BASE_LO: write_image = {jrn_base_lo_q, 12'd0};
      ADDR_JRN_BASE_HI: write_image = APB_DATA_W'(jrn_base_hi_q);
      ADDR_JRN_PAGES_LOG2: write_image = APB_DATA_W'(jrn_pages_log2_q);
      ADDR_JRN_IDLE_FLUSH: write_image = APB_DATA_W'(jrn_idle_flush_q);
      ADDR_JRN_CONSUMER_LO: write_image = jrn_consumer_lo_q;
      ADDR_JRN_CONSUMER_HI: write_image = jrn_consumer_q[SEQ_W-1:APB_DATA_W];
      ADDR_SESS_INDEX: write_image = APB_DATA_W'(sess_index_q);
      ADDR_SESS_DATA0: write_image = sess_data_q[0];
      ADDR_SESS_DATA1: write_image = sess_data_q[1];
      ADDR_SESS_DATA2: write_image = sess_data_q[2];
      ADDR_SESS_DATA3: write_image = sess_data_q[3];
      ADDR_SESS_FLAGS: write_image = APB_DATA_W'(sess_flags_q);
      ADDR_INSTR_INDEX: write_image = APB_DATA_W'(instr_index_q);
      ADDR_INSTR_BASE: write_image = instr_base_q;
      ADDR_INSTR_REF: write_image = instr_ref_q;
      ADDR_INSTR_INFO: write_image = APB_DATA_W'(instr_info_q);
      default: write_image = '0;
    endcase
  end

  // Reading a low half latches its high half
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      latch_valid_q <= 1'b0;
    end else if (do_read && pair_hit && !pair_high) begin
      latch_valid_q <= 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (do_read && pair_hit && !pair_high) begin
      hi_latch_q   <= pair_hi_now;
      latch_pair_q <= pair_index;
    end
  end

  // ==========================================================================
  // Settings
  // ==========================================================================

  // Of the registers, only KILL_SESSION can refuse a write at its own
  // address, so the others skip the refuse term and its full address decode.
  logic write_ok;

  assign write_ok = do_write && !refuse;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      run_q             <= 1'b0;
      port_enable_q     <= '0;
      lane_enable_q     <= '0;
      hold_window_q     <= '0;
      max_quantity_q    <= MAX_QUANTITY_RESET;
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
        ADDR_CTRL:            run_q <= merged[0];
        ADDR_PORT_ENABLE:     port_enable_q <= merged[NUM_PORTS-1:0];
        ADDR_LANE_ENABLE:     lane_enable_q <= merged[MAX_LANES-1:0] & LANES_PRESENT;
        ADDR_HOLD_WINDOW:     hold_window_q <= merged[HOLD_W-1:0];
        ADDR_MAX_QUANTITY:    max_quantity_q <= merged[QTY_W-1:0];
        ADDR_SEQ_BASE_LO:     seq_base_lo_q <= merged;
        ADDR_SEQ_BASE_HI:     seq_base_hi_q <= merged;
        ADDR_JRN_BASE_LO:     jrn_base_lo_q <= merged[APB_DATA_W-1:12];
        ADDR_JRN_BASE_HI:     jrn_base_hi_q <= merged[JRN_BASE_HI_W-1:0];
        ADDR_JRN_PAGES_LOG2:  jrn_pages_log2_q <= merged[JRN_PAGES_LOG2_W-1:0];
        ADDR_JRN_IDLE_FLUSH:  jrn_idle_flush_q <= merged[15:0];
        ADDR_JRN_CONSUMER_LO: jrn_consumer_lo_q <= merged;
        ADDR_JRN_CONSUMER_HI: jrn_consumer_q <= {merged, jrn_consumer_lo_q};
        default:              ;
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

  // Kill requests, one at a time, each held until its port acknowledges
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      kill_req_q <= '0;
    end else begin
      for (int p = 0; p < NUM_PORTS; p++) begin
        if (write_ok && (apb.paddr == ADDR_KILL_SESSION) &&
            (merged[SESSION_W-1:LOCAL_SESSION_W] == PORT_W'(p))) begin
          kill_req_q[p] <= 1'b1;
        end else if (cfg.kill_ack[p]) begin
          kill_req_q[p] <= 1'b0;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (write_ok && (apb.paddr == ADDR_KILL_SESSION)) begin
      kill_session_q <= merged[SESSION_W-1:0];
    end
  end

  assign cfg.run            = run_q;
  assign cfg.port_enable    = port_enable_q;
  assign cfg.lane_enable    = lane_enable_q;
  assign cfg.hold_window    = hold_window_q;
  assign cfg.seq_base       = {seq_base_hi_q, seq_base_lo_q};
  assign cfg.seq_base_load  = seq_base_load_q;
  assign cfg.max_quantity   = max_quantity_q;
  assign cfg.jrn_base       = {jrn_base_hi_q, jrn_base_lo_q, 12'd0};
  assign cfg.jrn_pages_log2 = jrn_pages_log2_q;
  assign cfg.jrn_idle_flush = jrn_idle_flush_q;
  assign cfg.jrn_consumer   = jrn_consumer_q;
  assign cfg.jrn_retry      = jrn_retry_q;
  assign cfg.kill_req       = kill_req_q;
  assign cfg.kill_session   = kill_session_q;

  // ==========================================================================
  // Session table window
  // ==========================================================================

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      sess_index_q <= '0;
    end else if (do_write && (apb.paddr == ADDR_SESS_INDEX)) begin
      sess_index_q <= merged[SESSION_W-1:0];
    end
  end

  for (genvar w = 0; w < SESS_WORDS; w++) begin : g_sess_word
    always_ff @(posedge clk) begin
      if (!rst_n) begin
        sess_data_q[w] <= '0;
      end else if (busy_q && sess_ack_any && !sess_write_q) begin
        sess_data_q[w] <= sess_rdata[sess_index_q[SESSION_W-1:LOCAL_SESSION_W]][w*APB_DATA_W+:APB_DATA_W];
      end else if (do_write && (apb.paddr == ADDR_SESS_DATA0 + APB_ADDR_W'(4 * w))) begin
        sess_data_q[w] <= merged;
      end
    end
  end

  // The flags sit above the entry in table order {configured, enabled, killed}
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      sess_flags_q <= '0;
    end else if (busy_q && sess_ack_any && !sess_write_q) begin
      sess_flags_q <= {
        sess_rdata[sess_index_q[SESSION_W-1:LOCAL_SESSION_W]][SESSION_ENTRY_W],
        sess_rdata[sess_index_q[SESSION_W-1:LOCAL_SESSION_W]][SESSION_ENTRY_W+1],
        sess_rdata[sess_index_q[SESSION_W-1:LOCAL_SESSION_W]][SESSION_ENTRY_W+2]
      };
    end else if (do_write && (apb.paddr == ADDR_SESS_FLAGS)) begin
      sess_flags_q <= merged[2:0];
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      sess_req_q <= 1'b0;
    end else if (sess_start) begin
      sess_req_q <= 1'b1;
    end else if (sess_ack_any) begin
      sess_req_q <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (sess_start) begin
      sess_write_q <= command == CMD_WRITE;
    end
  end

  assign sess_wdata = {
    sess_flags_q[0],
    sess_flags_q[1],
    sess_flags_q[2],
    sess_data_q[3],
    sess_data_q[2],
    sess_data_q[1],
    sess_data_q[0]
  };

  for (genvar p = 0; p < NUM_PORTS; p++) begin : g_port
    assign sess_req_port[p] = sess_req_q &&
        (sess_index_q[SESSION_W-1:LOCAL_SESSION_W] == PORT_W'(p));
    assign session_tables[p].req = sess_req_port[p];
    assign session_tables[p].write = sess_write_q;
    assign session_tables[p].addr = sess_index_q[LOCAL_SESSION_W-1:0];
    assign session_tables[p].wdata = sess_wdata;
    assign sess_ack[p] = session_tables[p].ack && session_tables[p].req;
    assign sess_rdata[p] = session_tables[p].rdata;
  end

  assign sess_ack_any = sess_req_q && (sess_ack != '0);

  // ==========================================================================
  // Instrument table window
  // ==========================================================================

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      instr_index_q <= '0;
      instr_base_q  <= '0;
      instr_ref_q   <= '0;
      instr_info_q  <= '0;
    end else if (busy_q && instr_table.ack && !instr_write_q) begin
      {instr_info_q[12], instr_info_q[11:10], instr_ref_q, instr_base_q, instr_info_q[9:2],
       instr_info_q[1:0]} <= instr_rdata;
    end else if (do_write) begin
      case (apb.paddr)
        ADDR_INSTR_INDEX: instr_index_q <= merged[INSTR_W-1:0];
        ADDR_INSTR_BASE: instr_base_q <= merged;
        ADDR_INSTR_REF: instr_ref_q <= merged;
        ADDR_INSTR_INFO: instr_info_q <= merged[INFO_W-1:0];
        default: ;
      endcase
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      instr_req_q <= 1'b0;
    end else if (instr_start) begin
      instr_req_q <= 1'b1;
    end else if (instr_table.ack) begin
      instr_req_q <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (instr_start) begin
      instr_write_q <= command == CMD_WRITE;
    end
  end

  assign instr_rdata = instr_table.rdata;
  assign instr_table.req = instr_req_q;
  assign instr_table.write = instr_write_q;
  assign instr_table.addr = instr_index_q;
  assign instr_table.wdata = {
    instr_info_q[12],
    instr_info_q[11:10],
    instr_ref_q,
    instr_base_q,
    instr_info_q[9:2],
    instr_info_q[1:0]
  };

  // ==========================================================================
  // Counters
  // ==========================================================================

  assign count_event = {
    stat.md_update,
    stat.fill,
    stat.reject,
    stat.report,
    stat.stall_router,
    stat.stall_journal,
    stat.late,
    stat.released
  };

  // Events are registered first, so every counter starts at a register
  for (genvar c = 0; c < NUM_COUNTERS; c++) begin : g_counter
    always_ff @(posedge clk) begin
      if (!rst_n) begin
        count_event_q[c] <= 1'b0;
      end else if (count_event_q[c] || count_event[c]) begin
        count_event_q[c] <= count_event[c];
      end
    end

    hsm_count64 u_count (
        .clk  (clk),
        .rst_n(rst_n),
        .step (count_event_q[c]),
        .value({count_hi[c], count_lo[c]})
    );
  end

  logic unused_inputs;
  assign unused_inputs = ^{
    apb.pprot, apb.penable, cfg.jrn_idle, stat.late_port, stat.reject_reason
  };

endmodule
