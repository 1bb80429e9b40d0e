// ============================================================================
// tb_router.sv : router unit test against a routing model
// ============================================================================

module tb_router
  import hsm_pkg::*;
#(
    parameter int NUM_LANES        = 4,
    parameter int LANE_INSTRUMENTS = 256
);

  localparam int TABLE_DATA_W = INSTR_ENTRY_W + 1;
  localparam int WATCHDOG_CYCLES = 50000;
  localparam int MAX_CYCLES = 3000000;

  logic clk = 1'b0;
  logic rst_n = 1'b0;

  always #1 clk = !clk;

  // ==========================================================================
  // Interfaces and design
  // ==========================================================================

  hsm_seq_if sequenced ();
  hsm_lane_cmd_if lanes[NUM_LANES] ();
  hsm_order_if order ();
  hsm_event_if direct ();
  hsm_table_if #(
      .ADDR_W(INSTR_W),
      .DATA_W(TABLE_DATA_W)
  ) instr_table ();
  hsm_cfg_if cfg ();

  hsm_router #(
      .NUM_LANES       (NUM_LANES),
      .LANE_INSTRUMENTS(LANE_INSTRUMENTS)
  ) u_dut (
      .clk        (clk),
      .rst_n      (rst_n),
      .in         (sequenced),
      .lanes      (lanes),
      .order      (order),
      .direct     (direct),
      .instr_table(instr_table),
      .cfg        (cfg)
  );

  logic      [    NUM_LANES-1:0] lane_valid;
  logic      [    NUM_LANES-1:0] lane_ready;
  lane_cmd_t                     lane_cmd           [NUM_LANES];
  logic      [    NUM_LANES-1:0] lane_cfg_write;
  logic      [LOCAL_INSTR_W-1:0] lane_cfg_local     [NUM_LANES];
  logic      [      INSTR_W-1:0] lane_cfg_instrument[NUM_LANES];
  logic      [      PRICE_W-1:0] lane_cfg_base      [NUM_LANES];
  logic      [    NUM_LANES-1:0] lane_cfg_relation;
  relation_cfg_t                 lane_cfg_rel       [NUM_LANES];

  for (genvar l = 0; l < NUM_LANES; l++) begin : g_lane
    assign lane_valid[l]          = lanes[l].valid;
    assign lane_cmd[l]            = lanes[l].cmd;
    assign lanes[l].ready         = lane_ready[l];
    assign lane_cfg_write[l]      = lanes[l].cfg_write;
    assign lane_cfg_local[l]      = lanes[l].cfg_local;
    assign lane_cfg_instrument[l] = lanes[l].cfg_instrument;
    assign lane_cfg_base[l]       = lanes[l].cfg_base;
    assign lane_cfg_relation[l]   = lanes[l].cfg_relation;
    assign lane_cfg_rel[l]        = lanes[l].cfg_rel;
  end

  // ==========================================================================
  // Test settings
  // ==========================================================================

  string test_name;
  int    messages;
  int    ready_percent;
  int    journal_percent;
  int    valid_percent;
  int    errors;
  int    cycle;
  int    last_progress;
  int    table_reads;
  int    reads_read_stalled;
  int    reads_walk_stalled;

  initial begin
    if (!$value$plusargs("TEST=%s", test_name)) test_name = "random";
    if (!$value$plusargs("MESSAGES=%d", messages)) messages = 3000;
    if (!$value$plusargs("READY=%d", ready_percent)) ready_percent = 70;
    journal_percent = 90;
    valid_percent   = 80;
  end

  // ==========================================================================
  // Routing model
  // ==========================================================================

  logic         [NUM_INSTRUMENTS-1:0] model_configured;
  instr_entry_t                       model_entry      [NUM_INSTRUMENTS];
  logic         [      MAX_LANES-1:0] lane_enable;

  order_entry_t                       expect_order     [              $];
  event_t                             expect_direct    [              $];
  int                                 expect_direct_tag[              $];
  lane_cmd_t                          expect_lane      [      NUM_LANES] [$];
  int                                 expect_lane_tag  [      NUM_LANES] [$];
  int                                 message_count;
  int                                 last_tag;
  int                                 direct_loaded;
  int                                 lane_loaded      [      NUM_LANES];

  // Counts that show the lane rules were exercised
  int                                 control_disabled;
  int                                 walk_changed;
  int                                 walk_kept;
  int                                 uncross_count;

  // Cfg forwarding expectations: lane, local, instrument, base
  logic         [               63:0] expect_cfg       [              $];

  // Relation writes expected on each lane, and counts of the rule outcomes
  // and phase commands seen
  relation_cfg_t                      expect_relation  [      NUM_LANES] [$];
  int                                 outcome_count    [               8];
  int                                 phase_commands;

  function automatic logic [MAX_LANES-1:0] enabled_lanes();
    logic [MAX_LANES-1:0] mask;
    mask = '0;
    for (int l = 0; l < NUM_LANES; l++) mask[l] = lane_enable[l];
    return mask;
  endfunction

  // Configured and on a lane that is present and enabled
  function automatic logic usable(int instrument);
    int lane;
    lane = int'(model_entry[instrument].lane);
    return model_configured[instrument] && lane < NUM_LANES && lane_enable[lane];
  endfunction

  // Tags order every item by message, then source: direct 0, lane l is l+1
  function automatic void push_event(event_t evt);
    expect_direct.push_back(evt);
    expect_direct_tag.push_back(message_count * 8);
  endfunction

  function automatic void push_cmd(int lane, lane_cmd_t cmd);
    expect_lane[lane].push_back(cmd);
    expect_lane_tag[lane].push_back(message_count * 8 + lane + 1);
  endfunction

  function automatic event_t reject_event(msg_t m, logic [REASON_W-1:0] reason);
    event_t evt;
    evt            = '0;
    evt.kind       = EVT_REJECT;
    evt.last       = 1'b1;
    evt.reason     = reason;
    evt.side       = m.side;
    evt.instrument = m.instrument;
    evt.session    = m.session;
    evt.order_id   = m.order_id[25:0];
    evt.quantity   = {16'd0, m.quantity};
    evt.client_id  = m.client_id;
    return evt;
  endfunction

  function automatic event_t ack_event(logic [3:0] kind, msg_t m, logic last);
    event_t evt;
    evt            = '0;
    evt.kind       = kind;
    evt.last       = last;
    evt.session    = m.session;
    evt.client_id  = m.client_id;
    evt.instrument = (kind == EVT_MASS_ACK) ? '0 : m.instrument;
    return evt;
  endfunction

  function automatic lane_cmd_t base_cmd(seq_msg_t s);
    lane_cmd_t cmd;
    cmd           = '0;
    cmd.last      = 1'b1;
    cmd.session   = s.msg.session;
    cmd.firm      = s.firm;
    cmd.priv_firm = s.priv_firm;
    cmd.client_id = s.msg.client_id;
    return cmd;
  endfunction

  function automatic lane_cmd_t end_cmd();
    lane_cmd_t cmd;
    cmd      = '0;
    cmd.op   = CMD_END;
    cmd.last = 1'b1;
    return cmd;
  endfunction

  function automatic lane_cmd_t uncross_cmd(int instrument, logic last);
    lane_cmd_t cmd;
    cmd             = '0;
    cmd.op          = CMD_UNCROSS;
    cmd.last        = last;
    cmd.match       = 1'b1;
    cmd.local_instr = model_entry[instrument].local_index;
    cmd.instrument  = INSTR_W'(instrument);
    cmd.base        = model_entry[instrument].base;
    cmd.ref_price   = model_entry[instrument].ref_price;
    return cmd;
  endfunction

  function automatic lane_cmd_t phase_cmd(int instrument, logic last);
    lane_cmd_t cmd;
    cmd             = '0;
    cmd.op          = CMD_PHASE;
    cmd.last        = last;
    cmd.local_instr = model_entry[instrument].local_index;
    cmd.instrument  = INSTR_W'(instrument);
    cmd.base        = model_entry[instrument].base;
    return cmd;
  endfunction

  function automatic logic in_relation(int instrument);
    return model_entry[instrument].link_valid != 2'b00;
  endfunction

  // Signed distance of the price from the band base
  function automatic longint band_offset(logic [31:0] price, logic [31:0] base);
    return longint'($signed(price)) - longint'($signed(base));
  endfunction

  function automatic void model_message(seq_msg_t s);
    msg_t                         m;
    order_entry_t                 entry;
    logic         [MAX_LANES-1:0] enabled;
    int                           instrument;
    int                           table_lane;
    int                           order_lane;
    logic                         reject;
    logic         [ REASON_W-1:0] reason;
    lane_cmd_t                    cmd;
    longint                       offset;
    logic         [          1:0] old_phase;

    m          = s.msg;
    entry      = '0;
    entry.seq  = s.seq;
    entry.late = m.late;
    enabled    = enabled_lanes();
    instrument = int'(m.instrument);
    table_lane = int'(model_entry[instrument].lane);
    order_lane = int'(m.order_id[24:23]);
    reject     = 1'b0;
    reason     = '0;
    offset     = band_offset(m.price, model_entry[instrument].base);
    old_phase  = model_entry[instrument].phase;
    cmd        = base_cmd(s);

    if (m.verdict != 0) begin
      reject = 1'b1;
      reason = m.verdict;
    end else if (m.msg_type == MSG_ADD) begin
      if (!model_configured[instrument]) begin
        reject = 1'b1;
        reason = RSN_UNKNOWN_INSTRUMENT;
      end else if (table_lane >= NUM_LANES || !enabled[table_lane]) begin
        reject = 1'b1;
        reason = RSN_LANE_DISABLED;
      end else if (old_phase == PHASE_CLOSED) begin
        reject = 1'b1;
        reason = RSN_PHASE;
      end else if (old_phase != PHASE_OPEN && (m.tif == TIF_IOC || m.tif == TIF_FOK || m.post_only)) begin
        reject = 1'b1;
        reason = RSN_PHASE;
      end else if (!m.market && (offset < 0 || offset > 255)) begin
        reject = 1'b1;
        reason = RSN_OUT_OF_BAND;
      end else begin
        cmd.op                  = CMD_ADD;
        cmd.match               = old_phase == PHASE_OPEN;
        cmd.local_instr         = model_entry[instrument].local_index;
        cmd.instrument          = m.instrument;
        cmd.base                = model_entry[instrument].base;
        cmd.ref_price           = model_entry[instrument].ref_price;
        cmd.side                = m.side;
        cmd.market              = m.market;
        cmd.tif                 = m.tif;
        cmd.post_only           = m.post_only;
        cmd.stp                 = m.stp;
        cmd.level               = m.market ? (m.side ? 8'd0 : 8'd255) : offset[7:0];
        cmd.quantity            = m.quantity;
        cmd.display             = m.display;
        cmd.order_id            = m.order_id[ORDER_ID_W-1:0];
        entry.lanes[table_lane] = 1'b1;
        push_cmd(table_lane, cmd);
      end
    end else if (m.msg_type == MSG_CANCEL) begin
      if (order_lane >= NUM_LANES || !enabled[order_lane]) begin
        reject = 1'b1;
        reason = RSN_UNKNOWN_ORDER;
      end else begin
        cmd.op                  = CMD_CANCEL;
        cmd.instrument          = m.instrument;
        cmd.order_id            = m.order_id[25:0];
        cmd.side                = m.side;
        cmd.quantity            = m.quantity;
        entry.lanes[order_lane] = 1'b1;
        push_cmd(order_lane, cmd);
      end
    end else if (m.msg_type == MSG_REPLACE) begin
      if (!model_configured[instrument]) begin
        reject = 1'b1;
        reason = RSN_UNKNOWN_INSTRUMENT;
      end else if (table_lane >= NUM_LANES || !enabled[table_lane]) begin
        reject = 1'b1;
        reason = RSN_LANE_DISABLED;
      end else if (table_lane != order_lane) begin
        reject = 1'b1;
        reason = RSN_INSTRUMENT_MISMATCH;
      end else if (old_phase == PHASE_CLOSED) begin
        reject = 1'b1;
        reason = RSN_PHASE;
      end else if (offset < 0 || offset > 255) begin
        reject = 1'b1;
        reason = RSN_OUT_OF_BAND;
      end else begin
        cmd.op                  = CMD_REPLACE;
        cmd.match               = old_phase == PHASE_OPEN;
        cmd.local_instr         = model_entry[instrument].local_index;
        cmd.instrument          = m.instrument;
        cmd.base                = model_entry[instrument].base;
        cmd.ref_price           = model_entry[instrument].ref_price;
        cmd.post_only           = m.post_only;
        cmd.stp                 = m.stp;
        cmd.level               = offset[7:0];
        cmd.quantity            = m.quantity;
        cmd.order_id            = m.order_id[25:0];
        cmd.side                = m.side;
        entry.lanes[table_lane] = 1'b1;
        push_cmd(table_lane, cmd);
      end
    end else if (m.msg_type == MSG_MASS_CANCEL) begin
      entry.direct = 1'b1;
      push_event(ack_event(EVT_MASS_ACK, m, 1'b1));
      cmd.op          = CMD_MASS_CANCEL;
      cmd.mass_scope  = m.scope;
      cmd.mass_target = m.order_id[11:0];
      for (int l = 0; l < NUM_LANES; l++) begin
        if (enabled[l]) begin
          entry.lanes[l] = 1'b1;
          push_cmd(l, cmd);
        end
      end
    end else if (m.msg_type == MSG_CONTROL && m.action == CTL_SET_PHASE && m.scope) begin
      entry.direct = 1'b1;
      entry.lanes  = enabled;
      begin
        event_t pending;
        pending = ack_event(EVT_CONTROL_ACK, m, 1'b0);
        for (int i = 0; i < NUM_INSTRUMENTS; i++) begin
          if (usable(i) && model_entry[i].phase != m.phase) begin
            walk_changed++;
            push_event(pending);
            pending            = '0;
            pending.kind       = EVT_PHASE;
            pending.instrument = INSTR_W'(i);
            pending.phase      = m.phase;
          end
        end
        pending.last = 1'b1;
        push_event(pending);
      end
      for (int l = 0; l < NUM_LANES; l++) begin
        if (enabled[l]) begin
          for (int i = 0; i < NUM_INSTRUMENTS; i++) begin
            logic owned;
            owned = usable(i) && int'(model_entry[i].lane) == l;
            if (owned && model_entry[i].phase != PHASE_OPEN && m.phase == PHASE_OPEN) begin
              push_cmd(l, uncross_cmd(i, 1'b0));
            end else if (owned && model_entry[i].phase == PHASE_OPEN && m.phase != PHASE_OPEN &&
                         in_relation(i)) begin
              phase_commands++;
              push_cmd(l, phase_cmd(i, 1'b0));
            end
          end
          push_cmd(l, end_cmd());
        end
      end
      for (int i = 0; i < NUM_INSTRUMENTS; i++) begin
        if (usable(i)) begin
          model_entry[i].phase = m.phase;
        end else if (model_configured[i] && model_entry[i].phase != m.phase) begin
          walk_kept++;
        end
      end
    end else if (m.msg_type == MSG_CONTROL && m.action == CTL_SET_PHASE) begin
      if (!model_configured[instrument]) begin
        reject = 1'b1;
        reason = RSN_UNKNOWN_INSTRUMENT;
      end else if (table_lane >= NUM_LANES || !enabled[table_lane]) begin
        reject = 1'b1;
        reason = RSN_LANE_DISABLED;
      end else begin
        event_t phase_event;
        entry.direct = 1'b1;
        entry.lanes  = enabled;
        push_event(ack_event(EVT_CONTROL_ACK, m, 1'b0));
        phase_event            = '0;
        phase_event.kind       = EVT_PHASE;
        phase_event.last       = 1'b1;
        phase_event.instrument = m.instrument;
        phase_event.phase      = m.phase;
        push_event(phase_event);
        for (int l = 0; l < NUM_LANES; l++) begin
          if (enabled[l]) begin
            if (l == table_lane && old_phase != PHASE_OPEN && m.phase == PHASE_OPEN) begin
              uncross_count++;
              push_cmd(l, uncross_cmd(instrument, 1'b1));
            end else if (l == table_lane && old_phase == PHASE_OPEN && m.phase != PHASE_OPEN &&
                         in_relation(instrument)) begin
              phase_commands++;
              push_cmd(l, phase_cmd(instrument, 1'b1));
            end else begin
              push_cmd(l, end_cmd());
            end
          end
        end
        model_entry[instrument].phase = m.phase;
      end
    end else if (m.msg_type == MSG_CONTROL && m.action == CTL_SET_REFERENCE) begin
      if (!model_configured[instrument]) begin
        reject = 1'b1;
        reason = RSN_UNKNOWN_INSTRUMENT;
      end else if (table_lane >= NUM_LANES || !enabled[table_lane]) begin
        reject = 1'b1;
        reason = RSN_LANE_DISABLED;
      end else begin
        event_t ref_event;
        entry.direct = 1'b1;
        push_event(ack_event(EVT_CONTROL_ACK, m, 1'b0));
        ref_event            = '0;
        ref_event.kind       = EVT_REFERENCE;
        ref_event.last       = 1'b1;
        ref_event.instrument = m.instrument;
        ref_event.price      = m.price;
        push_event(ref_event);
        model_entry[instrument].ref_price = m.price;
      end
    end else if (m.msg_type == MSG_CONTROL && m.action == CTL_KILL_SESSION) begin
      entry.direct = 1'b1;
      push_event(ack_event(EVT_CONTROL_ACK, m, 1'b1));
      cmd.op          = CMD_MASS_CANCEL;
      cmd.mass_scope  = SCOPE_SESSION;
      cmd.mass_target = m.order_id[11:0];
      cmd.kill        = 1'b1;
      for (int l = 0; l < NUM_LANES; l++) begin
        if (enabled[l]) begin
          entry.lanes[l] = 1'b1;
          push_cmd(l, cmd);
        end
      end
    end else if (m.msg_type == MSG_CONTROL) begin
      reject = 1'b1;
      reason = RSN_BAD_FIELD;
    end else begin
      reject = 1'b1;
      reason = RSN_UNKNOWN_TYPE;
    end

    if (reject) begin
      entry.direct = 1'b1;
      entry.lanes  = '0;
      push_event(reject_event(m, reason));
      if (m.verdict == 0 && m.msg_type == MSG_CONTROL && reason == RSN_LANE_DISABLED) begin
        control_disabled++;
      end
    end
    expect_order.push_back(entry);
    message_count++;
  endfunction

  // ==========================================================================
  // Stimulus
  // ==========================================================================

  int          configured_list[$];
  logic [63:0] next_seq;

  function automatic instr_entry_t random_entry();
    instr_entry_t entry;
    int pick;
    entry             = '0;
    entry.phase       = 2'($urandom_range(0, 3));
    entry.lane        = 2'($urandom_range(0, MAX_LANES - 1));
    entry.local_index = 8'($urandom_range(0, LANE_INSTRUMENTS - 1));
    pick              = $urandom_range(0, 9);
    if (pick == 0) begin
      entry.base = 32'h7FFF_FF80 + 32'($urandom_range(0, 'h7F));
    end else if (pick == 1) begin
      entry.base = 32'h8000_0000 + 32'($urandom_range(0, 'hFF));
    end else begin
      entry.base = 32'($urandom_range(0, 200000)) - 32'd100000;
    end
    entry.ref_price = entry.base + 32'($urandom_range(0, 255));
    return entry;
  endfunction

  function automatic seq_msg_t random_message(int walk_percent, int mass_percent);
    seq_msg_t s;
    msg_t     m;
    int       pick;
    int       instrument;

    s = '0;
    s.seq = next_seq;
    s.port = 4'($urandom);
    s.injected = 1'($urandom);
    s.firm = 12'($urandom);
    s.priv_firm = 1'($urandom);
    m = msg_t'({$urandom, $urandom, $urandom, $urandom, $urandom, $urandom, $urandom, $urandom});

    if (configured_list.size() != 0 && $urandom_range(0, 99) < 85) begin
      instrument = configured_list[$urandom_range(0, configured_list.size()-1)];
    end else begin
      instrument = $urandom_range(0, NUM_INSTRUMENTS - 1);
    end
    m.instrument = INSTR_W'(instrument);

    pick = $urandom_range(0, 99);
    if (pick < walk_percent) begin
      m.msg_type = MSG_CONTROL;
      m.action   = CTL_SET_PHASE;
      m.scope    = 1'b1;
    end else if (pick < walk_percent + mass_percent) begin
      m.msg_type = ($urandom_range(0, 1) == 0) ? MSG_MASS_CANCEL : MSG_CONTROL;
      m.action   = CTL_KILL_SESSION;
    end else begin
      pick = $urandom_range(0, 99);
      if (pick < 40) m.msg_type = MSG_ADD;
      else if (pick < 58) m.msg_type = MSG_CANCEL;
      else if (pick < 76) m.msg_type = MSG_REPLACE;
      else if (pick < 80) m.msg_type = MSG_MASS_CANCEL;
      else if (pick < 96) begin
        m.msg_type = MSG_CONTROL;
        m.scope    = 1'b0;
      end else m.msg_type = 4'($urandom_range(0, 15));
    end

    // Prices mostly near the band, sometimes far off
    pick = $urandom_range(0, 99);
    if (pick < 85) begin
      m.price = model_entry[instrument].base + 32'($urandom_range(0, 271)) - 32'd8;
    end else if (pick < 90) begin
      m.price = model_entry[instrument].base + 32'h8000_0000 + 32'($urandom_range(0, 255));
    end

    // Replaces usually name an order on the instrument's own lane
    if (m.msg_type == MSG_REPLACE && $urandom_range(0, 99) < 80) begin
      m.order_id[24:23] = model_entry[instrument].lane;
    end
    if (m.msg_type == MSG_CONTROL && m.action == 2'd3 && $urandom_range(0, 3) != 0) begin
      m.action = 2'($urandom_range(0, 2));
    end
    if (m.msg_type == MSG_ADD && $urandom_range(0, 99) < 60) begin
      m.tif       = TIF_REST;
      m.post_only = 1'b0;
    end

    m.verdict = ($urandom_range(0, 99) < 15) ? 5'($urandom_range(1, 20)) : 5'd0;
    s.msg = m;
    next_seq++;
    return s;
  endfunction

  // ==========================================================================
  // Drivers
  // ==========================================================================

  seq_msg_t send_queue[$];

  initial begin
    sequenced.valid         = 1'b0;
    sequenced.data          = '0;
    sequenced.journal_ready = 1'b0;
    instr_table.req         = 1'b0;
    instr_table.write       = 1'b0;
    instr_table.addr        = '0;
    instr_table.wdata       = '0;
    order.ready             = 1'b0;
    direct.ready            = 1'b0;
    lane_ready              = '0;
    cfg.lane_enable         = '0;
    cfg.run                 = 1'b0;
  end

  // Sequencer and reset: one block, so reset release and the first message
  // after it land in the same cycle without a race
  int       reset_cycles = 5;
  logic     fired = 1'b0;
  logic     first_message = 1'b0;
  logic     first_pending = 1'b0;
  seq_msg_t first_data;

  always @(negedge clk) begin
    if (reset_cycles > 0) begin
      if (rst_n) clear_model();
      rst_n                   = 1'b0;
      sequenced.valid         = 1'b0;
      sequenced.journal_ready = 1'b0;
      fired                   = 1'b0;
      reset_cycles--;
      if (reset_cycles == 0) begin
        rst_n = 1'b1;
        if (first_message) begin
          first_pending           = 1'b1;
          sequenced.valid         = 1'b1;
          sequenced.data          = first_data;
          sequenced.journal_ready = 1'b1;
          first_message           = 1'b0;
        end
      end
    end else begin
      if (fired) begin
        sequenced.valid = 1'b0;
        fired           = 1'b0;
      end
      sequenced.journal_ready = $urandom_range(0, 99) < journal_percent;
      if (!sequenced.valid && send_queue.size() != 0 && $urandom_range(0, 99) < valid_percent) begin
        sequenced.valid = 1'b1;
        sequenced.data  = send_queue.pop_front();
      end
    end
  end

  always @(posedge clk) begin
    if (rst_n && first_pending) begin
      if (!sequenced.fire) begin
        $error("message in the first cycle after reset not taken");
        errors++;
      end
      first_pending = 1'b0;
    end
    if (rst_n && sequenced.fire) begin
      model_message(sequenced.data);
      fired = 1'b1;
    end
  end

  // Sinks
  always @(negedge clk) begin
    order.ready  <= $urandom_range(0, 99) < ready_percent;
    direct.ready <= $urandom_range(0, 99) < ready_percent;
    for (int l = 0; l < NUM_LANES; l++) begin
      lane_ready[l] <= $urandom_range(0, 99) < ready_percent;
    end
  end

  // ==========================================================================
  // Monitors
  // ==========================================================================

  // Items are checked in drain order as the issue stage loads them. Lane
  // commands wait in queues of their own, so transfers of different sources
  // may pass one another at the ports.
  function automatic void check_tag(int tag, string what);
    if (tag < last_tag) begin
      $error("%s loaded out of drain order (tag %0d after %0d)", what, tag, last_tag);
      errors++;
    end
    last_tag = tag;
  endfunction

  function automatic void note_loads();
    if (u_dut.load_direct) begin
      if (direct_loaded < expect_direct_tag.size()) begin
        check_tag(expect_direct_tag[direct_loaded], "direct event");
      end
      direct_loaded++;
    end
    if (u_dut.load_lane) begin
      int l;
      l = int'(u_dut.load_lane_index);
      if (lane_loaded[l] < expect_lane_tag[l].size()) begin
        check_tag(expect_lane_tag[l][lane_loaded[l]], $sformatf("lane %0d command", l));
      end
      lane_loaded[l]++;
    end
  endfunction

  always @(posedge clk) begin
    cycle++;
    if (!rst_n) begin
      direct_loaded = 0;
      for (int l = 0; l < NUM_LANES; l++) lane_loaded[l] = 0;
    end else begin
      note_loads();
      if (order.valid && order.ready) begin
        last_progress = cycle;
        if (expect_order.size() == 0) begin
          $error("unexpected order entry %p", order.entry);
          errors++;
        end else begin
          order_entry_t want;
          want = expect_order.pop_front();
          if (order.entry !== want) begin
            $error("order entry %p, expected %p", order.entry, want);
            $display("  instrument %0d model phase %0d conf %b, design phase %0d conf %b",
                     u_dut.direct_event_q.instrument,
                     model_entry[u_dut.direct_event_q.instrument].phase,
                     model_configured[u_dut.direct_event_q.instrument],
                     u_dut.phase[u_dut.direct_event_q.instrument],
                     u_dut.configured[u_dut.direct_event_q.instrument]);
            errors++;
          end
        end
      end

      if (direct.valid && direct.ready) begin
        last_progress = cycle;
        if (expect_direct.size() == 0) begin
          $error("unexpected direct event %p", direct.evt);
          errors++;
        end else begin
          event_t want;
          want = expect_direct.pop_front();
          void'(expect_direct_tag.pop_front());
          direct_loaded--;
          if (direct.evt !== want) begin
            $error("direct event %p, expected %p", direct.evt, want);
            errors++;
          end
        end
      end

      for (int l = 0; l < NUM_LANES; l++) begin
        if (lane_valid[l] && lane_ready[l]) begin
          last_progress = cycle;
          if (expect_lane[l].size() == 0) begin
            $error("unexpected lane %0d command %p", l, lane_cmd[l]);
            errors++;
          end else begin
            lane_cmd_t want;
            want = expect_lane[l].pop_front();
            void'(expect_lane_tag[l].pop_front());
            lane_loaded[l]--;
            if (lane_cmd[l] !== want) begin
              $error("lane %0d command %p, expected %p", l, lane_cmd[l], want);
              errors++;
            end
          end
        end
      end

      for (int l = 0; l < NUM_LANES; l++) begin
        if (lane_cfg_write[l]) begin
          if (expect_cfg.size() == 0) begin
            $error("unexpected table copy write on lane %0d", l);
            errors++;
          end else begin
            logic [63:0] want;
            want = expect_cfg.pop_front();
            if ({8'(l), lane_cfg_local[l], 6'd0, lane_cfg_instrument[l], lane_cfg_base[l]} !== want) begin
              $error("lane %0d table copy write %h, expected %h", l, {8'(l), lane_cfg_local[l],
                                                                      6'd0, lane_cfg_instrument[l],
                                                                      lane_cfg_base[l]}, want);
              errors++;
            end
          end
        end
      end

      for (int l = 0; l < NUM_LANES; l++) begin
        if (lane_cfg_relation[l]) begin
          if (expect_relation[l].size() == 0) begin
            $error("unexpected relation write on lane %0d: %p", l, lane_cfg_rel[l]);
            errors++;
          end else begin
            relation_cfg_t want;
            want = expect_relation[l].pop_front();
            if (lane_cfg_rel[l] !== want) begin
              $error("lane %0d relation write %p, expected %p", l, lane_cfg_rel[l], want);
              errors++;
            end
          end
        end
      end

      if (sequenced.fire) last_progress = cycle;
    end

    if (cycle - last_progress > WATCHDOG_CYCLES || cycle > MAX_CYCLES) begin
      $error("watchdog: no progress since cycle %0d", last_progress);
      $display("queues: send %0d order %0d direct %0d lanes %b cfg %0d, req %b ack %b",
               send_queue.size(), expect_order.size(), expect_direct.size(), lanes_pending(),
               expect_cfg.size(), instr_table.req, instr_table.ack);
      $display("dut: read %b band %b issue %b walk %s idle %b", u_dut.read_valid, u_dut.band_valid,
               u_dut.issue_valid, u_dut.u_walk.state.name(), cfg.router_idle);
      $display(
          "issue: type %0d action %0d scope %b verdict %0d walk %b dcount %0d sent %0d lanes %b sent %b order %b upd %b/%b/%b",
          u_dut.msg.msg_type, u_dut.msg.action, u_dut.msg.scope, u_dut.msg.verdict, u_dut.plan_walk,
          u_dut.plan_direct_count, u_dut.sent_direct, u_dut.plan_lanes, u_dut.sent_lanes,
          u_dut.sent_order, u_dut.update_done, u_dut.plan_phase_update, u_dut.plan_ref_update);
      $display("outputs: order %b direct %b lanes %b all_free %b", u_dut.order_valid_q,
               u_dut.direct_valid_q, u_dut.lane_valid_q, u_dut.all_free);
      $display("TEST FAILED");
      $finish;
    end
  end

  // ==========================================================================
  // Table window
  // ==========================================================================

  // The acknowledge of a read, or of a write that touches no relation, comes
  // in the cycle after the request. A write of an instrument in a relation or
  // of a new spread is acknowledged 9 cycles after the request.
  int   access_latency;
  logic [3:0] access_status;

  task automatic table_access(input logic write, input int addr,
                              input logic [TABLE_DATA_W-1:0] wdata,
                              output logic [TABLE_DATA_W-1:0] rdata);
    @(negedge clk);
    instr_table.req   = 1'b1;
    instr_table.write = write;
    instr_table.addr  = INSTR_W'(addr);
    instr_table.wdata = wdata;
    access_latency    = 0;
    do begin
      @(posedge clk);
      access_latency++;
    end while (!instr_table.ack);
    access_latency--;
    rdata         = instr_table.rdata;
    access_status = cfg.instr_status;
    last_progress = cycle;
    @(negedge clk);
    instr_table.req = 1'b0;
  endtask

  // Refused writes by code
  // Sampled with the model's code once the design has returned the same
  // code. Only a lane of more than 64 instruments reaches SLOTS.
  logic [3:0] refused_status;

  covergroup router_refusal_cg;
    status_cp: coverpoint refused_status {
      bins legs = {TBL_LEGS};
      bins leg_full = {TBL_LEG_FULL};
      bins same_legs = {TBL_SAME_LEGS};
      bins slots = {TBL_SLOTS};
      bins locked = {TBL_LOCKED};
      bins open = {TBL_OPEN};
    }
  endgroup

  router_refusal_cg refusal_cg = new();

  // Slots in use on a lane: instruments with a link
  function automatic int model_slots(int lane);
    int used;
    used = 0;
    for (int i = 0; i < NUM_INSTRUMENTS; i++) begin
      if (in_relation(i) && int'(model_entry[i].lane) == lane) used++;
    end
    return used;
  endfunction

  function automatic int link_count(int instrument);
    return int'(model_entry[instrument].link_valid[0]) +
        int'(model_entry[instrument].link_valid[1]);
  endfunction

  function automatic logic names_spread(int instrument, int spread);
    return (model_entry[instrument].link_valid[0] && int'(model_entry[instrument].link0) == spread)
        || (model_entry[instrument].link_valid[1] && int'(model_entry[instrument].link1) == spread);
  endfunction

  function automatic logic common_spread(int front, int back);
    for (int k = 0; k < 2; k++) begin
      if (model_entry[front].link_valid[k] &&
          names_spread(back, int'(k == 0 ? model_entry[front].link0 : model_entry[front].link1))) begin
        return 1'b1;
      end
    end
    return 1'b0;
  endfunction

  function automatic logic bad_leg(int leg, int lane);
    return !model_configured[leg] || model_entry[leg].kind != KIND_OUTRIGHT ||
        int'(model_entry[leg].lane) != lane;
  endfunction

  // Outcome of a window write by the rules of the register map, first
  // failing rule first
  function automatic logic [3:0] model_rule(int addr, logic configured, instr_entry_t entry);
    instr_entry_t current;
    int           front;
    int           back;
    int           needed;
    current = model_entry[addr];
    front   = int'(entry.link0);
    back    = int'(entry.link1);
    if (in_relation(addr)) begin
      if (current.kind == KIND_SPREAD && (!configured || entry.kind == KIND_OUTRIGHT)) begin
        if (current.phase == PHASE_OPEN || model_entry[current.link0].phase == PHASE_OPEN ||
            model_entry[current.link1].phase == PHASE_OPEN) begin
          return TBL_OPEN;
        end
        return TBL_OK;
      end
      if (entry.lane != current.lane || entry.local_index != current.local_index ||
          entry.base != current.base || entry.kind != current.kind ||
          configured != model_configured[addr] || entry.phase != current.phase ||
          (current.kind == KIND_SPREAD &&
           (entry.link0 != current.link0 || entry.link1 != current.link1))) begin
        return TBL_LOCKED;
      end
      return TBL_OK;
    end
    if (entry.kind == KIND_SPREAD && configured) begin
      if (front == back || front == addr || back == addr || bad_leg(front, int'(entry.lane)) ||
          bad_leg(back, int'(entry.lane))) begin
        return TBL_LEGS;
      end
      if (entry.phase == PHASE_OPEN || model_entry[front].phase == PHASE_OPEN ||
          model_entry[back].phase == PHASE_OPEN) begin
        return TBL_OPEN;
      end
      if (link_count(front) == 2 || link_count(back) == 2) return TBL_LEG_FULL;
      if (common_spread(front, back)) return TBL_SAME_LEGS;
      needed = 1 + int'(!in_relation(front)) + int'(!in_relation(back));
      if (model_slots(int'(entry.lane)) + needed > RELATION_SLOTS) return TBL_SLOTS;
    end
    return TBL_OK;
  endfunction

  // The offset of a relation, worked out in wide arithmetic and saturated
  function automatic logic [REL_OFFSET_W-1:0] model_offset(int spread, int front, int back);
    longint exact;
    exact = longint'($signed(model_entry[front].base)) - longint'($signed(model_entry[back].base))
        - longint'($signed(model_entry[spread].base));
    if (exact > 2047) exact = 2047;
    if (exact < -2048) exact = -2048;
    return REL_OFFSET_W'(exact);
  endfunction

  function automatic relation_cfg_t model_relation(logic add, int spread, int front, int back);
    relation_cfg_t relation;
    relation.add          = add;
    relation.spread_local = model_entry[spread].local_index;
    relation.front_local  = model_entry[front].local_index;
    relation.back_local   = model_entry[back].local_index;
    relation.spread       = INSTR_W'(spread);
    relation.front        = INSTR_W'(front);
    relation.back         = INSTR_W'(back);
    relation.spread_base  = model_entry[spread].base;
    relation.front_base   = model_entry[front].base;
    relation.back_base    = model_entry[back].base;
    relation.offset       = model_offset(spread, front, back);
    return relation;
  endfunction

  function automatic void leg_add(int leg, int spread);
    if (!model_entry[leg].link_valid[0]) begin
      model_entry[leg].link_valid[0] = 1'b1;
      model_entry[leg].link0 = INSTR_W'(spread);
    end else begin
      model_entry[leg].link_valid[1] = 1'b1;
      model_entry[leg].link1 = INSTR_W'(spread);
    end
  endfunction

  function automatic void leg_drop(int leg, int spread);
    if (model_entry[leg].link_valid[0] && int'(model_entry[leg].link0) == spread) begin
      model_entry[leg].link_valid[0] = 1'b0;
      model_entry[leg].link0 = '0;
    end
    if (model_entry[leg].link_valid[1] && int'(model_entry[leg].link1) == spread) begin
      model_entry[leg].link_valid[1] = 1'b0;
      model_entry[leg].link1 = '0;
    end
  endfunction

  // Window write checked against the rules. The legs of a spread go in the
  // links of the written entry. Returns the outcome.
  task automatic table_write_checked(int addr, logic configured, instr_entry_t entry,
                                     output logic [3:0] outcome);
    logic [TABLE_DATA_W-1:0] unused_rdata;
    logic [             3:0] want;
    logic                    slow;

    want = model_rule(addr, configured, entry);
    slow = in_relation(addr) || (entry.kind == KIND_SPREAD && configured);
    if (want == TBL_OK) model_accept(addr, configured, entry);
    table_access(1'b1, addr, {configured, entry}, unused_rdata);
    outcome = access_status;
    outcome_count[want]++;
    if (access_status !== want) begin
      $error("instrument %0d write outcome %0d, expected %0d", addr, access_status, want);
      errors++;
    end else if (want != TBL_OK) begin
      refused_status = want;
      refusal_cg.sample();
    end
    if (access_latency != (slow ? 9 : 1)) begin
      $error("instrument %0d write acknowledged %0d cycles after the request, expected %0d",
             addr, access_latency, slow ? 9 : 1);
      errors++;
    end
  endtask

  // Table, lane copy and relation writes of an accepted write
  function automatic void model_accept(int addr, logic configured, instr_entry_t entry);
    logic         adding;
    instr_entry_t stored;
    int           front;
    int           back;

    stored = entry;
    adding = 1'b0;
    if (in_relation(addr) && model_entry[addr].kind == KIND_SPREAD &&
        (!configured || entry.kind == KIND_OUTRIGHT)) begin
      // Removal
      front = int'(model_entry[addr].link0);
      back  = int'(model_entry[addr].link1);
      if (int'(model_entry[addr].lane) < NUM_LANES) begin
        expect_relation[model_entry[addr].lane].push_back(model_relation(1'b0, addr, front, back));
      end
      leg_drop(front, addr);
      leg_drop(back, addr);
      stored.link_valid = '0;
      stored.link0 = '0;
      stored.link1 = '0;
    end else if (in_relation(addr)) begin
      stored.link_valid = model_entry[addr].link_valid;
      stored.link0 = model_entry[addr].link0;
      stored.link1 = model_entry[addr].link1;
    end else if (entry.kind == KIND_SPREAD && configured) begin
      front = int'(entry.link0);
      back  = int'(entry.link1);
      stored.link_valid = 2'b11;
      adding = 1'b1;
      leg_add(front, addr);
      leg_add(back, addr);
    end else begin
      stored.link_valid = '0;
      stored.link0 = '0;
      stored.link1 = '0;
    end
    model_configured[addr] = configured;
    model_entry[addr] = stored;
    if (int'(entry.lane) < NUM_LANES) begin
      expect_cfg.push_back({8'(entry.lane), entry.local_index, 6'd0, INSTR_W'(addr), entry.base});
    end
    if (adding && int'(entry.lane) < NUM_LANES) begin
      expect_relation[entry.lane].push_back(model_relation(1'b1, addr, front, back));
    end
  endfunction

  task automatic table_write(int addr, logic configured, instr_entry_t entry);
    logic [3:0] outcome;
    table_write_checked(addr, configured, entry, outcome);
  endtask

  // Entries of the relation tests
  function automatic instr_entry_t outright(int lane, int instrument, logic [1:0] phase);
    instr_entry_t entry;
    entry             = '0;
    entry.lane        = LANE_W'(lane);
    entry.local_index = LOCAL_INSTR_W'(instrument % LANE_INSTRUMENTS);
    entry.base        = 32'($urandom_range(0, 4000)) - 32'd1000;
    entry.ref_price   = entry.base + 32'($urandom_range(0, 255));
    entry.phase       = phase;
    return entry;
  endfunction

  function automatic instr_entry_t outright_based(int lane, int instrument,
                                                  logic [PRICE_W-1:0] base);
    instr_entry_t entry;
    entry           = outright(lane, instrument, PHASE_PREOPEN);
    entry.base      = base;
    entry.ref_price = base;
    return entry;
  endfunction

  function automatic instr_entry_t spread_entry(int lane, int instrument, int front, int back,
                                                logic [1:0] phase);
    instr_entry_t entry;
    entry       = outright(lane, instrument, phase);
    entry.kind  = KIND_SPREAD;
    entry.base  = 32'($urandom_range(0, 600)) - 32'd300;
    entry.link0 = INSTR_W'(front);
    entry.link1 = INSTR_W'(back);
    return entry;
  endfunction

  // The outcome the test names must agree with the rules, and a write after
  // a refusal must find the table unchanged
  task automatic expect_outcome(int addr, logic configured, instr_entry_t entry,
                                logic [3:0] want);
    logic [3:0] outcome;
    table_write_checked(addr, configured, entry, outcome);
    if (outcome !== want) begin
      $error("instrument %0d write gave outcome %0d, the test expects %0d", addr, outcome, want);
      errors++;
    end
    if (want != TBL_OK) table_check(addr);
  endtask

  task automatic check_relation_offset(int spread, int want);
    logic [REL_OFFSET_W-1:0] offset;
    offset = model_offset(spread, int'(model_entry[spread].link0), int'(model_entry[spread].link1));
    if (offset !== REL_OFFSET_W'(want)) begin
      $error("spread %0d offset %0d, expected %0d", spread, $signed(offset), want);
      errors++;
    end
  endtask

  task automatic table_check(int addr);
    logic [TABLE_DATA_W-1:0] rdata;
    table_access(1'b0, addr, '0, rdata);
    if (rdata[INSTR_ENTRY_W] !== model_configured[addr]) begin
      $error("instrument %0d configured %b, expected %b", addr, rdata[INSTR_ENTRY_W],
             model_configured[addr]);
      errors++;
    end else if (model_configured[addr] && rdata[INSTR_ENTRY_W-1:0] !== model_entry[addr]) begin
      $error("instrument %0d entry %h, expected %h", addr, rdata[INSTR_ENTRY_W-1:0],
             model_entry[addr]);
      errors++;
    end
  endtask

  // During traffic only lane, local index, base and the configured flag are
  // fixed, because phase and reference change in-band
  task automatic table_check_static();
    logic         [TABLE_DATA_W-1:0] rdata;
    instr_entry_t                    entry;
    int                              addr;
    addr = configured_list[$urandom_range(0, configured_list.size()-1)];
    repeat ($urandom_range(0, 6)) @(negedge clk);
    table_access(1'b0, addr, '0, rdata);
    entry = rdata[INSTR_ENTRY_W-1:0];
    if (rdata[INSTR_ENTRY_W] !== 1'b1 || entry.lane !== model_entry[addr].lane ||
        entry.local_index !== model_entry[addr].local_index ||
        entry.base !== model_entry[addr].base) begin
      $error("instrument %0d read during traffic %h, expected %h", addr, rdata, {
             1'b1, model_entry[addr]});
      errors++;
    end
    table_reads++;
  endtask

  // Window read timed from its request. The router grants the window in
  // the cycle of the request, so the acknowledge must come in the cycle
  // after it, whatever the pipeline and the outputs are doing.
  task automatic table_check_timed();
    logic         [TABLE_DATA_W-1:0] rdata;
    instr_entry_t                    entry;
    int                              addr;
    int                              waited;
    logic                            read_stalled;
    logic                            walk_stalled;

    addr = configured_list[$urandom_range(0, configured_list.size()-1)];
    @(negedge clk);
    instr_table.req   = 1'b1;
    instr_table.write = 1'b0;
    instr_table.addr  = INSTR_W'(addr);
    waited            = 0;
    do begin
      @(posedge clk);
      if (waited == 0) begin
        read_stalled = u_dut.read_valid && u_dut.read_used_ram && !u_dut.read_advance;
        walk_stalled = u_dut.u_walk.state.name() == "WALK_LANE_EVAL";
      end
      waited++;
    end while (!instr_table.ack && waited < 64);
    rdata         = instr_table.rdata;
    last_progress = cycle;
    @(negedge clk);
    instr_table.req = 1'b0;

    if (waited != 2) begin
      $error("window read of instrument %0d acknowledged %0d cycles after the request, expected 1",
             addr, waited - 1);
      errors++;
    end
    entry = rdata[INSTR_ENTRY_W-1:0];
    if (rdata[INSTR_ENTRY_W] !== 1'b1 || entry.lane !== model_entry[addr].lane ||
        entry.local_index !== model_entry[addr].local_index ||
        entry.base !== model_entry[addr].base) begin
      $error("instrument %0d read with stalled outputs %h, expected %h", addr, rdata, {
             1'b1, model_entry[addr]});
      errors++;
    end
    table_reads++;
    if (read_stalled) reads_read_stalled++;
    if (walk_stalled) reads_walk_stalled++;
  endtask

  task automatic load_table(int count);
    int picked[int];
    configured_list.delete();
    for (int n = 0; n < count; n++) begin
      int addr;
      addr = $urandom_range(0, NUM_INSTRUMENTS - 1);
      if (!picked.exists(addr)) begin
        picked[addr] = 1;
        configured_list.push_back(addr);
        table_write(addr, 1'b1, random_entry());
      end
    end
    // A few writes that leave an entry unconfigured
    for (int n = 0; n < 8; n++) begin
      int addr;
      addr = $urandom_range(0, NUM_INSTRUMENTS - 1);
      if (!picked.exists(addr)) begin
        picked[addr] = 1;
        table_write(addr, 1'b0, random_entry());
      end
    end
  endtask

  task automatic check_table();
    foreach (configured_list[n]) table_check(configured_list[n]);
    for (int n = 0; n < 16; n++) table_check($urandom_range(0, NUM_INSTRUMENTS - 1));
  endtask

  // ==========================================================================
  // Sequences
  // ==========================================================================

  function automatic logic relations_pending();
    for (int l = 0; l < NUM_LANES; l++) if (expect_relation[l].size() != 0) return 1'b1;
    return 1'b0;
  endfunction

  function automatic logic lanes_pending();
    for (int l = 0; l < NUM_LANES; l++) if (expect_lane[l].size() != 0) return 1'b1;
    return 1'b0;
  endfunction

  task automatic wait_drained();
    while (send_queue.size() != 0 || sequenced.valid || expect_order.size() != 0 ||
           expect_direct.size() != 0 || !cfg.router_idle || lanes_pending() ||
           expect_cfg.size() != 0 || relations_pending()) begin
      @(posedge clk);
    end
    repeat (4) @(posedge clk);
  endtask

  task automatic send(int count, int walk_percent, int mass_percent);
    for (int n = 0; n < count; n++)
      send_queue.push_back(random_message(walk_percent, mass_percent));
  endtask

  task automatic send_walk(logic [1:0] new_phase);
    seq_msg_t s;
    s              = random_message(0, 0);
    s.msg.msg_type = MSG_CONTROL;
    s.msg.action   = CTL_SET_PHASE;
    s.msg.scope    = 1'b1;
    s.msg.phase    = new_phase;
    s.msg.verdict  = '0;
    send_queue.push_back(s);
  endtask

  // One control message for one instrument
  task automatic send_control(logic [1:0] action, int instrument, logic [1:0] new_phase,
                              logic [PRICE_W-1:0] price);
    seq_msg_t s;
    s                = random_message(0, 0);
    s.msg.msg_type   = MSG_CONTROL;
    s.msg.action     = action;
    s.msg.scope      = 1'b0;
    s.msg.instrument = INSTR_W'(instrument);
    s.msg.phase      = new_phase;
    s.msg.price      = price;
    s.msg.verdict    = '0;
    send_queue.push_back(s);
  endtask

  // Phase and reference read through the window against values worked out
  // by the test itself, apart from the model
  task automatic expect_entry(int addr, logic [1:0] want_phase, logic [PRICE_W-1:0] want_ref);
    logic         [TABLE_DATA_W-1:0] rdata;
    instr_entry_t                    entry;
    table_access(1'b0, addr, '0, rdata);
    entry = rdata[INSTR_ENTRY_W-1:0];
    if (entry.phase !== want_phase || entry.ref_price !== want_ref) begin
      $error("instrument %0d phase %0d reference %0d, expected phase %0d reference %0d", addr,
             entry.phase, entry.ref_price, want_phase, want_ref);
      errors++;
    end
  endtask

  // Instruments 0 to count-1 on lane i % NUM_LANES and OPEN, except the
  // moved ones, then a walk to OPEN that must end within the bound
  task automatic gap_walk(int count, int moved[$]);
    int last_moved;
    int limit;
    int start;
    int took;

    last_moved = -1;
    for (int i = 0; i < count; i++) begin
      instr_entry_t entry;
      entry       = random_entry();
      entry.lane  = LANE_W'(i % NUM_LANES);
      entry.phase = PHASE_OPEN;
      foreach (moved[n]) begin
        if (moved[n] == i) begin
          entry.phase = (n % 2 == 0) ? PHASE_PREOPEN : PHASE_HALTED;
          last_moved  = (i > last_moved) ? i : last_moved;
        end
      end
      table_write(i, 1'b1, entry);
    end
    wait_drained();

    // Direct pass, then each lane scans up to the last moved instrument
    limit = NUM_INSTRUMENTS + 8 + NUM_LANES * (last_moved + 1 + 2 * moved.size() + 4);
    send_walk(PHASE_OPEN);
    while (!sequenced.fire) @(posedge clk);
    start = cycle;
    wait_drained();
    took = cycle - start - 4;
    $display("tb_router: walk with %0d instruments moved took %0d cycles, bound %0d", moved.size(),
             took, limit);
    if (took > limit) begin
      $error("walk took %0d cycles, above %0d", took, limit);
      errors++;
    end
  endtask

  function automatic void clear_model();
    send_queue.delete();
    expect_order.delete();
    expect_direct.delete();
    expect_direct_tag.delete();
    expect_cfg.delete();
    for (int l = 0; l < NUM_LANES; l++) begin
      expect_lane[l].delete();
      expect_lane_tag[l].delete();
    end
    model_configured = '0;
    for (int i = 0; i < NUM_INSTRUMENTS; i++) begin
      model_entry[i].link_valid = '0;
      model_entry[i].link0 = '0;
      model_entry[i].link1 = '0;
    end
    for (int l = 0; l < NUM_LANES; l++) expect_relation[l].delete();
    configured_list.delete();
    last_tag = 0;
  endfunction

  task automatic do_reset(int cycles, logic with_message);
    if (with_message) begin
      first_data = random_message(0, 0);
      first_data.msg.msg_type = MSG_CANCEL;
      first_data.msg.verdict = '0;
      first_message = 1'b1;
    end
    reset_cycles = cycles + 1;
    while (reset_cycles != 0) @(posedge clk);
  endtask

  initial begin
    errors             = 0;
    control_disabled   = 0;
    walk_changed       = 0;
    walk_kept          = 0;
    uncross_count      = 0;
    phase_commands     = 0;
    outcome_count      = '{default: 0};
    reads_read_stalled = 0;
    reads_walk_stalled = 0;
    cycle              = 0;
    last_progress      = 0;
    message_count      = 0;
    last_tag           = 0;
    next_seq           = 64'h0000_0001_0000_0000 + 64'($urandom);
    model_configured   = '0;
    for (int i = 0; i < NUM_INSTRUMENTS; i++) model_entry[i] = '0;
    $display("tb_router: test %s, %0d lanes", test_name, NUM_LANES);

    while (reset_cycles != 0) @(posedge clk);

    case (test_name)

      "random": begin
        for (int segment = 0; segment < 3; segment++) begin
          lane_enable     = 4'($urandom_range(1, 15));
          cfg.lane_enable = lane_enable;
          load_table(250);
          check_table();
          send(messages / 3, 1, 4);
          while (send_queue.size() != 0) table_check_static();
          wait_drained();
          check_table();
        end
      end

      "walk": begin
        lane_enable     = 4'hF;
        cfg.lane_enable = lane_enable;
        ready_percent   = 35;
        load_table(700);
        send_walk(PHASE_OPEN);
        send(50, 0, 0);
        send_walk(PHASE_PREOPEN);
        send_walk(PHASE_PREOPEN);
        send(50, 0, 0);
        send_walk(PHASE_OPEN);
        wait_drained();
        lane_enable     = 4'b0110;
        cfg.lane_enable = lane_enable;
        send_walk(PHASE_HALTED);
        send_walk(PHASE_OPEN);
        send(100, 2, 2);
        wait_drained();
        lane_enable     = 4'b0000;
        cfg.lane_enable = lane_enable;
        send_walk(PHASE_CLOSED);
        send(20, 0, 5);
        wait_drained();
        check_table();
      end

      "window_wait": begin
        int spells[5];
        spells          = '{0, 0, 0, 10, 50};
        lane_enable     = 4'hF;
        cfg.lane_enable = lane_enable;
        load_table(300);
        wait_drained();

        // Traffic with the outputs held not ready for long spells
        send(messages / 2, 0, 2);
        while (send_queue.size() != 0) begin
          ready_percent = spells[$urandom_range(0, 4)];
          repeat ($urandom_range(0, 20)) @(negedge clk);
          table_check_timed();
        end
        ready_percent = 70;
        wait_drained();

        // Walks to OPEN with the lanes stalled in their passes. A one-lane
        // build evaluates fewer instruments a walk, so it takes more rounds.
        for (int round = 0; round < 8 && (round < 3 || reads_walk_stalled < 40); round++) begin
          send_walk(PHASE_PREOPEN);
          send_walk(PHASE_OPEN);
          send(20, 0, 0);
          while (send_queue.size() != 0 || sequenced.valid || !cfg.router_idle) begin
            ready_percent = spells[$urandom_range(0, 4)] / 2 + 1;
            repeat ($urandom_range(0, 10)) @(negedge clk);
            table_check_timed();
          end
          ready_percent = 70;
          wait_drained();
        end

        $display("tb_router: %0d timed window reads, %0d on a stalled read stage, %0d on a walk evaluation",
                 table_reads, reads_read_stalled, reads_walk_stalled);
        if (reads_read_stalled < 20 || reads_walk_stalled < 20) begin
          $error("too few window reads met a stalled read stage or a walk evaluation");
          errors++;
        end
        check_table();
      end

      "walk_gaps": begin
        int none[$];
        lane_enable     = 4'hF;
        cfg.lane_enable = lane_enable;
        ready_percent   = 100;
        journal_percent = 100;
        valid_percent   = 100;

        // Lanes 0 and 1 own nothing to open, lanes 2 and 3 do
        gap_walk(16, '{2, 7});

        // Lanes 1 and 3 own nothing to open
        gap_walk(16, '{6, 4});

        // Nothing to open, so every lane pass is the end mark alone
        gap_walk(16, none);

        // Lane 0 alone, at the top of the table
        gap_walk(NUM_INSTRUMENTS, '{NUM_INSTRUMENTS - 4});
        check_table();
      end

      "phase_disabled": begin
        // Lane 1 is disabled. Lanes 2 and 3 are enabled, and absent from a
        // one-lane build.
        int                 names      [8];
        logic [        1:0] lanes_of   [8];
        logic [        1:0] phases_of  [8];
        logic               on_lane    [8];
        logic [        1:0] want_phase [8];
        logic [PRICE_W-1:0] want_ref   [8];
        int                 count_from;

        names = '{10, 11, 12, 13, 14, 20, 1000, 0};
        lanes_of = '{0, 1, 2, 1, 1, 3, 1, 1};
        phases_of = '{
            PHASE_PREOPEN,
            PHASE_PREOPEN,
            PHASE_HALTED,
            PHASE_CLOSED,
            PHASE_PREOPEN,
            PHASE_OPEN,
            PHASE_PREOPEN,
            PHASE_HALTED
        };
        lane_enable = 4'b1101;
        cfg.lane_enable = lane_enable;
        configured_list.delete();
        for (int n = 0; n < 8; n++) begin
          instr_entry_t entry;
          entry       = random_entry();
          entry.lane  = lanes_of[n];
          entry.phase = phases_of[n];
          // Entry 14 is written unconfigured, so its lane is never consulted
          table_write(names[n], names[n] != 14, entry);
          if (names[n] != 14) configured_list.push_back(names[n]);
          on_lane[n]    = (int'(lanes_of[n]) < NUM_LANES) && lane_enable[lanes_of[n]];
          want_phase[n] = entry.phase;
          want_ref[n]   = entry.ref_price;
        end
        wait_drained();

        // Single-instrument changes: lane 1 rejects, 14 is unconfigured
        count_from = control_disabled;
        send_control(CTL_SET_PHASE, 11, PHASE_OPEN, 0);
        send_control(CTL_SET_REFERENCE, 11, 32'd0, want_ref[1] + 32'd3);
        send_control(CTL_SET_PHASE, 13, PHASE_OPEN, 0);
        send_control(CTL_SET_PHASE, 14, PHASE_OPEN, 0);
        send_control(CTL_SET_REFERENCE, 14, 32'd0, 32'd77);
        send_control(CTL_SET_PHASE, 12, PHASE_PREOPEN, 0);
        send_control(CTL_SET_REFERENCE, 12, 32'd0, want_ref[2] + 32'd5);
        send_control(CTL_SET_PHASE, 10, PHASE_HALTED, 0);
        wait_drained();
        if (on_lane[2]) begin
          want_phase[2] = PHASE_PREOPEN;
          want_ref[2]   = want_ref[2] + 32'd5;
        end
        want_phase[0] = PHASE_HALTED;
        if (control_disabled - count_from != (on_lane[2] ? 3 : 5)) begin
          $error("%0d control messages rejected LANE_DISABLED, expected %0d",
                 control_disabled - count_from, on_lane[2] ? 3 : 5);
          errors++;
        end
        for (int n = 0; n < 8; n++) begin
          if (names[n] != 14) expect_entry(names[n], want_phase[n], want_ref[n]);
        end

        // Walks with lane 1 disabled keep its instruments as they were
        send_walk(PHASE_OPEN);
        send_walk(PHASE_OPEN);
        wait_drained();
        for (int n = 0; n < 8; n++) begin
          if (on_lane[n]) want_phase[n] = PHASE_OPEN;
          if (names[n] != 14) expect_entry(names[n], want_phase[n], want_ref[n]);
        end
        if (walk_kept == 0) begin
          $error("no walk kept the phase of an instrument on a disabled lane");
          errors++;
        end

        // Lane 1 enabled again: its instruments enter OPEN through the uncross
        lane_enable     = 4'hF;
        cfg.lane_enable = lane_enable;
        repeat (4) @(posedge clk);
        count_from = uncross_count;
        send_control(CTL_SET_PHASE, 11, PHASE_OPEN, 0);
        send_walk(PHASE_OPEN);
        wait_drained();
        for (int n = 0; n < 8; n++) begin
          on_lane[n] = (int'(lanes_of[n]) < NUM_LANES) && lane_enable[lanes_of[n]];
          if (on_lane[n]) want_phase[n] = PHASE_OPEN;
          if (names[n] != 14) expect_entry(names[n], want_phase[n], want_ref[n]);
        end
        if (NUM_LANES > 1 && uncross_count - count_from != 1) begin
          $error("instrument 11 re-enabled gave %0d uncrosses, expected 1",
                 uncross_count - count_from);
          errors++;
        end
        $display(
            "tb_router: %0d control rejects for a disabled lane, %0d walk phases kept, %0d changed",
            control_disabled, walk_kept, walk_changed);
        check_table();
      end

      "mass_disabled": begin
        lane_enable     = 4'b1011;
        cfg.lane_enable = lane_enable;
        load_table(300);
        send(messages, 1, 25);
        wait_drained();
        check_table();
      end

      "reset": begin
        lane_enable     = 4'hF;
        cfg.lane_enable = lane_enable;
        load_table(200);
        send(400, 1, 4);
        repeat (300) @(posedge clk);
        do_reset(3, 1'b1);
        wait_drained();
        load_table(200);
        send(400, 1, 4);
        repeat (150) @(posedge clk);
        do_reset(1, 1'b0);
        load_table(200);
        send(600, 1, 4);
        wait_drained();
        check_table();
      end

      "rate": begin
        int fires;
        int start;
        int latency;
        lane_enable     = 4'hF;
        cfg.lane_enable = lane_enable;
        ready_percent   = 100;
        journal_percent = 100;
        valid_percent   = 100;
        load_table(300);
        wait_drained();

        // Unloaded latency of one add, from release to the lane command
        begin
          seq_msg_t s;
          int       instrument;
          instrument = configured_list[0];
          s = random_message(0, 0);
          s.msg.msg_type   = MSG_ADD;
          s.msg.verdict    = '0;
          s.msg.instrument = INSTR_W'(instrument);
          send_queue.push_back(s);
          while (!sequenced.fire) @(posedge clk);
          start = cycle;
          @(posedge clk);
          while (!(order.valid || direct.valid || lane_valid != '0)) @(posedge clk);
          latency = cycle - start;
          $display("tb_router: release to first output %0d cycles", latency);
          if (latency > 5) begin
            $error("latency %0d cycles above 5", latency);
            errors++;
          end
        end
        wait_drained();

        // Sustained rate of adds, cancels and replaces
        for (int n = 0; n < 2000; n++) begin
          seq_msg_t s;
          s = random_message(0, 0);
          s.msg.msg_type = (n % 3 == 0) ? MSG_ADD : (n % 3 == 1) ? MSG_CANCEL : MSG_REPLACE;
          send_queue.push_back(s);
        end
        fires = 0;
        start = cycle;
        while (send_queue.size() != 0) begin
          @(posedge clk);
          if (sequenced.fire) fires++;
        end
        $display("tb_router: %0d messages in %0d cycles", fires, cycle - start);
        if (2 * fires < cycle - start - 4) begin
          $error("router below one message per two cycles");
          errors++;
        end
        wait_drained();
      end

      "relations": begin
        instr_entry_t entry;
        logic [3:0]   outcome;
        int           spread;
        int           count_from;
        int           related_open;
        lane_enable     = 4'hF;
        cfg.lane_enable = lane_enable;
        configured_list.delete();

        // Slots of lane 3, a chain of spreads over outrights 500 to 535.
        // 31 spreads hold 63 slots, and a spread between the two ends of the
        // chain takes the last one.
        for (int i = 500; i <= 535; i++) begin
          table_write(i, 1'b1, outright(3, i, PHASE_CLOSED));
        end
        for (int k = 0; k <= 30; k++) begin
          expect_outcome(600 + k, 1'b1, spread_entry(3, 600 + k, 500 + k, 501 + k, PHASE_CLOSED),
                         TBL_OK);
        end
        expect_outcome(631, 1'b1, spread_entry(3, 631, 500, 531, PHASE_CLOSED), TBL_OK);
        expect_outcome(632, 1'b1, spread_entry(3, 632, 532, 533, PHASE_CLOSED), TBL_SLOTS);
        expect_outcome(632, 1'b1, spread_entry(3, 632, 501, 532, PHASE_CLOSED), TBL_LEG_FULL);

        // Removal frees the spread's slot and those of legs left with no link
        entry = model_entry[631];
        entry.kind = KIND_OUTRIGHT;
        expect_outcome(631, 1'b1, entry, TBL_OK);
        expect_outcome(632, 1'b1, spread_entry(3, 632, 532, 533, PHASE_CLOSED), TBL_SLOTS);
        expect_outcome(632, 1'b1, spread_entry(3, 632, 500, 532, PHASE_CLOSED), TBL_SLOTS);
        expect_outcome(632, 1'b1, spread_entry(3, 632, 531, 500, PHASE_CLOSED), TBL_OK);
        entry = model_entry[600];
        expect_outcome(600, 1'b0, entry, TBL_OK);
        entry = model_entry[632];
        expect_outcome(632, 1'b0, entry, TBL_OK);
        expect_outcome(633, 1'b1, spread_entry(3, 633, 532, 533, PHASE_CLOSED), TBL_OK);
        expect_outcome(634, 1'b1, spread_entry(3, 634, 534, 535, PHASE_CLOSED), TBL_SLOTS);
        if (model_slots(3) != RELATION_SLOTS) begin
          $error("lane 3 holds %0d relation slots, expected %0d", model_slots(3), RELATION_SLOTS);
          errors++;
        end
        wait_drained();

        // Outrights 100 to 140 on lane 0 in PREOPEN, 150 on lane 1, 151 not
        // configured, and a lane 3 spread leaves the lane
        lane_enable     = 4'h7;
        cfg.lane_enable = lane_enable;
        for (int i = 100; i <= 140; i++) begin
          table_write(i, 1'b1, outright(0, i, PHASE_PREOPEN));
          configured_list.push_back(i);
        end
        table_write(150, 1'b1, outright(1, 150, PHASE_PREOPEN));
        table_write(151, 1'b0, outright(0, 151, PHASE_PREOPEN));

        // Legs that are equal, the spread itself, unconfigured, on another
        // lane, or a spread
        expect_outcome(200, 1'b1, spread_entry(0, 200, 100, 100, PHASE_PREOPEN), TBL_LEGS);
        expect_outcome(200, 1'b1, spread_entry(0, 200, 200, 101, PHASE_PREOPEN), TBL_LEGS);
        expect_outcome(200, 1'b1, spread_entry(0, 200, 101, 200, PHASE_PREOPEN), TBL_LEGS);
        expect_outcome(200, 1'b1, spread_entry(0, 200, 100, 151, PHASE_PREOPEN), TBL_LEGS);
        expect_outcome(200, 1'b1, spread_entry(0, 200, 150, 100, PHASE_PREOPEN), TBL_LEGS);
        expect_outcome(201, 1'b1, spread_entry(0, 201, 100, 101, PHASE_PREOPEN), TBL_OK);
        expect_outcome(200, 1'b1, spread_entry(0, 200, 201, 102, PHASE_PREOPEN), TBL_LEGS);
        expect_outcome(200, 1'b1, spread_entry(0, 200, 102, 201, PHASE_PREOPEN), TBL_LEGS);

        // A spread written OPEN or with an OPEN leg
        expect_outcome(200, 1'b1, spread_entry(0, 200, 102, 103, PHASE_OPEN), TBL_OPEN);
        send_control(CTL_SET_PHASE, 104, PHASE_OPEN, 0);
        wait_drained();
        expect_outcome(200, 1'b1, spread_entry(0, 200, 105, 104, PHASE_PREOPEN), TBL_OPEN);
        count_from = phase_commands;
        send_control(CTL_SET_PHASE, 104, PHASE_PREOPEN, 0);
        wait_drained();
        if (phase_commands != count_from) begin
          $error("an instrument in no relation gave a phase command");
          errors++;
        end

        // A leg of two spreads, and two legs already joined
        expect_outcome(202, 1'b1, spread_entry(0, 202, 102, 100, PHASE_PREOPEN), TBL_OK);
        expect_outcome(200, 1'b1, spread_entry(0, 200, 100, 103, PHASE_PREOPEN), TBL_LEG_FULL);
        expect_outcome(200, 1'b1, spread_entry(0, 200, 103, 100, PHASE_PREOPEN), TBL_LEG_FULL);
        expect_outcome(203, 1'b1, spread_entry(0, 203, 105, 106, PHASE_CLOSED), TBL_OK);
        expect_outcome(200, 1'b1, spread_entry(0, 200, 106, 105, PHASE_PREOPEN), TBL_SAME_LEGS);
        expect_outcome(200, 1'b1, spread_entry(0, 200, 105, 106, PHASE_PREOPEN), TBL_SAME_LEGS);

        // Offsets beyond and at the ends of the 12-bit range
        table_write(110, 1'b1, outright_based(0, 110, 32'h7FFF_FF00));
        table_write(111, 1'b1, outright_based(0, 111, 32'h8000_0000));
        table_write(112, 1'b1, outright_based(0, 112, 32'd2047));
        table_write(113, 1'b1, outright_based(0, 113, 32'd0));
        table_write(114, 1'b1, outright_based(0, 114, 32'd2047));
        table_write(115, 1'b1, outright_based(0, 115, 32'd0));
        entry = spread_entry(0, 204, 110, 111, PHASE_PREOPEN);
        entry.base = 32'hFFFF_FF00;
        expect_outcome(204, 1'b1, entry, TBL_OK);
        entry = spread_entry(0, 205, 111, 112, PHASE_PREOPEN);
        entry.base = 32'h0000_0100;
        expect_outcome(205, 1'b1, entry, TBL_OK);
        entry = spread_entry(0, 206, 112, 113, PHASE_PREOPEN);
        entry.base = 32'd0;
        expect_outcome(206, 1'b1, entry, TBL_OK);
        entry = spread_entry(0, 207, 115, 114, PHASE_PREOPEN);
        entry.base = 32'd1;
        expect_outcome(207, 1'b1, entry, TBL_OK);
        check_relation_offset(204, 2047);
        check_relation_offset(205, -2048);
        check_relation_offset(206, 2047);
        check_relation_offset(207, -2048);

        // A leg or spread in a relation takes a new reference price only
        entry = model_entry[101];
        entry.base = entry.base + 32'd1;
        expect_outcome(101, 1'b1, entry, TBL_LOCKED);
        entry = model_entry[101];
        entry.lane = 2'd1;
        expect_outcome(101, 1'b1, entry, TBL_LOCKED);
        entry = model_entry[101];
        entry.local_index = entry.local_index + 8'd1;
        expect_outcome(101, 1'b1, entry, TBL_LOCKED);
        entry = model_entry[101];
        entry.phase = PHASE_HALTED;
        expect_outcome(101, 1'b1, entry, TBL_LOCKED);
        entry = model_entry[101];
        expect_outcome(101, 1'b0, entry, TBL_LOCKED);
        entry = model_entry[101];
        entry.kind = KIND_SPREAD;
        expect_outcome(101, 1'b1, entry, TBL_LOCKED);
        entry = model_entry[101];
        entry.ref_price = entry.ref_price + 32'd9;
        entry.link_valid = '0;
        entry.link0 = 10'd7;
        expect_outcome(101, 1'b1, entry, TBL_OK);
        entry = model_entry[201];
        entry.link1 = 10'd103;
        expect_outcome(201, 1'b1, entry, TBL_LOCKED);
        entry = model_entry[201];
        entry.base = entry.base - 32'd1;
        expect_outcome(201, 1'b1, entry, TBL_LOCKED);
        entry = model_entry[201];
        entry.ref_price = entry.ref_price - 32'd5;
        expect_outcome(201, 1'b1, entry, TBL_OK);
        check_table();

        // Phase commands as related instruments leave OPEN. Every entry on
        // lane 0 enters OPEN through its uncross first.
        configured_list.push_back(201);
        configured_list.push_back(202);
        configured_list.push_back(203);
        send_walk(PHASE_OPEN);
        wait_drained();
        related_open = 0;
        for (int i = 0; i < NUM_INSTRUMENTS; i++) begin
          if (usable(i) && in_relation(i) && model_entry[i].phase == PHASE_OPEN) related_open++;
        end
        if (related_open < 14) begin
          $error("only %0d instruments in a relation are OPEN", related_open);
          errors++;
        end

        // Removal while the spread or a leg is OPEN
        entry = model_entry[201];
        expect_outcome(201, 1'b0, entry, TBL_OPEN);
        count_from = phase_commands;
        send_control(CTL_SET_PHASE, 201, PHASE_HALTED, 0);
        send_control(CTL_SET_PHASE, 130, PHASE_HALTED, 0);
        wait_drained();
        if (phase_commands != count_from + 1) begin
          $error("single phase changes gave %0d phase commands, expected 1",
                 phase_commands - count_from);
          errors++;
        end
        expect_outcome(201, 1'b0, entry, TBL_OPEN);

        // A walk out of OPEN, then a walk that changes nothing
        count_from = phase_commands;
        send_walk(PHASE_PREOPEN);
        send_walk(PHASE_PREOPEN);
        wait_drained();
        if (phase_commands != count_from + related_open - 1) begin
          $error("walk out of OPEN gave %0d phase commands, expected %0d",
                 phase_commands - count_from, related_open - 1);
          errors++;
        end

        // Removal once all three are out of OPEN. Leg 100 drops both
        // spreads, and a new spread takes its first link again.
        entry = model_entry[201];
        expect_outcome(201, 1'b0, entry, TBL_OK);
        entry = model_entry[202];
        entry.kind = KIND_OUTRIGHT;
        expect_outcome(202, 1'b1, entry, TBL_OK);
        if (model_entry[100].link_valid != 2'b00) begin
          $error("leg 100 keeps links after both its spreads were removed");
          errors++;
        end
        expect_outcome(208, 1'b1, spread_entry(0, 208, 101, 100, PHASE_PREOPEN), TBL_OK);
        configured_list.push_back(208);
        check_table();
        $display("tb_router: outcomes OK %0d, LEGS %0d, LEG_FULL %0d, SAME_LEGS %0d, SLOTS %0d, LOCKED %0d, OPEN %0d, %0d phase commands",
                 outcome_count[TBL_OK], outcome_count[TBL_LEGS], outcome_count[TBL_LEG_FULL],
                 outcome_count[TBL_SAME_LEGS], outcome_count[TBL_SLOTS], outcome_count[TBL_LOCKED],
                 outcome_count[TBL_OPEN], phase_commands);
      end

      "relations_random": begin
        int pool_first;
        int pool_size;
        int common_codes[4];
        common_codes    = '{TBL_OK, TBL_LEGS, TBL_LOCKED, TBL_OPEN};
        lane_enable     = 4'hF;
        cfg.lane_enable = lane_enable;
        pool_first      = 700;
        pool_size       = 40;
        for (int round = 0; round < 12; round++) begin
          // Table writes while stopped, about half of them on relations
          for (int n = 0; n < 60; n++) begin
            instr_entry_t entry;
            int addr;
            int pick;
            int lane;
            addr = pool_first + $urandom_range(0, pool_size - 1);
            lane = $urandom_range(0, 9) == 0 ? 1 : 0;
            pick = $urandom_range(0, 99);
            if (pick < 40) begin
              entry = spread_entry(lane, addr, pool_first + $urandom_range(0, pool_size - 1),
                                   pool_first + $urandom_range(0, pool_size - 1),
                                   2'($urandom_range(0, 3)));
              if ($urandom_range(0, 3) == 0) entry.phase = PHASE_OPEN;
              else if (entry.phase == PHASE_OPEN) entry.phase = PHASE_PREOPEN;

              // Some take the legs of a spread that exists, in either order
              if ($urandom_range(0, 3) == 0) begin
                int other;
                other = pool_first + $urandom_range(0, pool_size - 1);
                if (model_entry[other].kind == KIND_SPREAD && in_relation(other)) begin
                  entry.link0 = $urandom_range(0, 1) ? model_entry[other].link0 :
                                                       model_entry[other].link1;
                  entry.link1 = entry.link0 == model_entry[other].link0 ?
                      model_entry[other].link1 : model_entry[other].link0;
                end
              end
              table_write(addr, $urandom_range(0, 9) != 0, entry);
            end else if (pick < 75 && model_configured[addr]) begin
              // Rewrite of the entry as it stands, with one field changed
              entry = model_entry[addr];
              case ($urandom_range(0, 7))
                0: entry.kind = !entry.kind;
                1: entry.base = entry.base + 32'd1;
                2: entry.phase = 2'($urandom_range(0, 3));
                3: entry.link0 = INSTR_W'(pool_first + $urandom_range(0, pool_size - 1));
                4: entry.lane = 2'($urandom_range(0, 1));
                default: entry.ref_price = entry.ref_price + 32'($urandom_range(1, 9));
              endcase
              table_write(addr, $urandom_range(0, 5) != 0, entry);
            end else begin
              entry = outright(lane, addr, 2'($urandom_range(0, 3)));
              table_write(addr, $urandom_range(0, 9) != 0, entry);
            end
          end
          wait_drained();

          // Traffic with walks and single phase changes
          configured_list.delete();
          for (int i = pool_first; i < pool_first + pool_size; i++) begin
            if (model_configured[i]) configured_list.push_back(i);
          end
          if (configured_list.size() == 0) continue;
          for (int n = 0; n < 30; n++) begin
            send_control(CTL_SET_PHASE, configured_list[$urandom_range(0, configured_list.size() - 1)],
                         2'($urandom_range(0, 3)), 0);
            if ($urandom_range(0, 9) == 0) send_walk(2'($urandom_range(0, 3)));
            if ($urandom_range(0, 3) == 0) send(3, 0, 2);
          end
          wait_drained();
          check_table();
        end
        $display("tb_router: outcomes OK %0d, LEGS %0d, LEG_FULL %0d, SAME_LEGS %0d, SLOTS %0d, LOCKED %0d, OPEN %0d, %0d phase commands, %0d uncrosses",
                 outcome_count[TBL_OK], outcome_count[TBL_LEGS], outcome_count[TBL_LEG_FULL],
                 outcome_count[TBL_SAME_LEGS], outcome_count[TBL_SLOTS], outcome_count[TBL_LOCKED],
                 outcome_count[TBL_OPEN], phase_commands, uncross_count);
        // LEG_FULL, SAME_LEGS and SLOTS are rare here and covered by the
        // directed test
        foreach (common_codes[n]) begin
          if (outcome_count[common_codes[n]] == 0) begin
            $error("no write gave outcome %0d", common_codes[n]);
            errors++;
          end
        end
        if (phase_commands < 20) begin
          $error("only %0d phase commands", phase_commands);
          errors++;
        end
      end

      default: begin
        $error("unknown test %s", test_name);
        errors++;
      end

    endcase

    $display("tb_router: %0d messages, %0d cycles, %0d table reads in traffic", message_count,
             cycle, table_reads);
    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED");
    $finish;
  end

endmodule
