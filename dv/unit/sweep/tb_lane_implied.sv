// ============================================================================
// tb_lane_implied.sv : implied fills through a whole lane
// ============================================================================

module tb_lane_implied;

  import hsm_pkg::*;

  localparam int LANE = 1;
  localparam int SLOTS = 64;
  localparam int INSTRS = 4;
  localparam int WATCHDOG = 5000;

  // One relation: spread S = F - K, and an outright X in no relation
  localparam int SPREAD = 0;
  localparam int FRONT = 1;
  localparam int BACK = 2;
  localparam int OTHER = 3;
  localparam int BASE[INSTRS] = '{-128, 1000, 1000, 2000};
  localparam int OFFSET = BASE[FRONT] - BASE[BACK] - BASE[SPREAD];
  localparam int GLOBAL = 200;

  localparam int AGG_SESSION = 7;
  localparam int AGG_FIRM = 70;
  localparam int REST_SESSION = 3;
  localparam int REST_FIRM = 30;
  localparam logic [CLIENT_ID_W-1:0] CLIENT = 48'h1234_5678_9ABC;

  logic clk = 1'b0;
  logic rst_n = 1'b0;

  always #1 clk = !clk;

  hsm_lane_cmd_if cmd_if ();
  hsm_event_if evt_if ();

  hsm_lane #(
      .LANE            (LANE),
      .LANE_INSTRUMENTS(INSTRS),
      .LANE_SLOTS      (SLOTS)
  ) u_dut (
      .clk    (clk),
      .rst_n  (rst_n),
      .cmd    (cmd_if),
      .events (evt_if),
      .resting()
  );

  // ==========================================================================
  // Commands and events
  // ==========================================================================

  longint cycle = 0;
  event_t observed[$];
  longint observed_cycle[$];
  event_t expected[$];
  int messages = 0;
  int errors = 0;
  int checked = 0;
  longint taken_cycle;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    evt_if.ready <= rst_n;
    if (rst_n && evt_if.valid && evt_if.ready) begin
      if (evt_if.evt.last) messages++;
      // Implied tops belong to the implied unit and are left out here
      if (evt_if.evt.kind != EVT_IMPLIED_TOP) begin
        observed.push_back(evt_if.evt);
        observed_cycle.push_back(cycle);
      end
    end
  end

  function automatic lane_cmd_t blank_cmd();
    lane_cmd_t c = '0;
    c.last  = 1'b1;
    c.match = 1'b1;
    return c;
  endfunction

  function automatic lane_cmd_t add_cmd(int instr, bit side, int level, int qty, int session,
                                        int firm, int tif = TIF_REST);
    lane_cmd_t c = blank_cmd();
    c.op          = CMD_ADD;
    c.local_instr = LOCAL_INSTR_W'(instr);
    c.instrument  = INSTR_W'(GLOBAL + instr);
    c.base        = PRICE_W'(BASE[instr]);
    c.side        = side;
    c.level       = LEVEL_W'(level);
    c.quantity    = QTY_W'(qty);
    c.session     = SESSION_W'(session);
    c.firm        = FIRM_W'(firm);
    c.tif         = 2'(tif);
    c.client_id   = CLIENT;
    return c;
  endfunction

  function automatic lane_cmd_t uncross_cmd(int instr);
    lane_cmd_t c = blank_cmd();
    c.op          = CMD_UNCROSS;
    c.local_instr = LOCAL_INSTR_W'(instr);
    c.instrument  = INSTR_W'(GLOBAL + instr);
    c.base        = PRICE_W'(BASE[instr]);
    return c;
  endfunction

  // The testbench drives at the falling edge
  task automatic send(lane_cmd_t c);
    int watch = 0;
    int ended = messages;
    @(negedge clk);
    cmd_if.valid = 1'b1;
    cmd_if.cmd   = c;
    do begin
      @(posedge clk);
      taken_cycle = cycle;
      if (++watch > WATCHDOG) $fatal(1, "TEST FAILED: command not taken");
    end while (!cmd_if.ready);
    @(negedge clk);
    cmd_if.valid = 1'b0;
    while (messages == ended) begin
      @(posedge clk);
      if (++watch > WATCHDOG) $fatal(1, "TEST FAILED: message does not end");
    end
    repeat (20) @(posedge clk);
  endtask

  task automatic reset_dut();
    @(negedge clk);
    rst_n               = 1'b0;
    cmd_if.valid        = 1'b0;
    cmd_if.cfg_write    = 1'b0;
    cmd_if.cfg_relation = 1'b0;
    cmd_if.cfg_rel      = '0;
    repeat (4) @(negedge clk);
    rst_n = 1'b1;
    repeat (2) @(negedge clk);
    for (int i = 0; i < INSTRS; i++) begin
      cmd_if.cfg_write      = 1'b1;
      cmd_if.cfg_local      = LOCAL_INSTR_W'(i);
      cmd_if.cfg_instrument = INSTR_W'(GLOBAL + i);
      cmd_if.cfg_base       = PRICE_W'(BASE[i]);
      @(negedge clk);
    end
    cmd_if.cfg_write = 1'b0;
    repeat (8) @(negedge clk);
    cmd_if.cfg_relation         = 1'b1;
    cmd_if.cfg_rel.add          = 1'b1;
    cmd_if.cfg_rel.spread_local = LOCAL_INSTR_W'(SPREAD);
    cmd_if.cfg_rel.front_local  = LOCAL_INSTR_W'(FRONT);
    cmd_if.cfg_rel.back_local   = LOCAL_INSTR_W'(BACK);
    cmd_if.cfg_rel.spread       = INSTR_W'(GLOBAL + SPREAD);
    cmd_if.cfg_rel.front        = INSTR_W'(GLOBAL + FRONT);
    cmd_if.cfg_rel.back         = INSTR_W'(GLOBAL + BACK);
    cmd_if.cfg_rel.spread_base  = PRICE_W'(BASE[SPREAD]);
    cmd_if.cfg_rel.front_base   = PRICE_W'(BASE[FRONT]);
    cmd_if.cfg_rel.back_base    = PRICE_W'(BASE[BACK]);
    cmd_if.cfg_rel.offset       = REL_OFFSET_W'(OFFSET);
    @(negedge clk);
    cmd_if.cfg_relation = 1'b0;
    repeat (16) @(negedge clk);
    // The relation becomes active as its three books open
    send(uncross_cmd(SPREAD));
    send(uncross_cmd(FRONT));
    send(uncross_cmd(BACK));
    observed.delete();
    observed_cycle.delete();
    expected.delete();
  endtask

  function automatic order_id_t slot_id(int slot);
    return '{transient: 1'b0, lane: LANE_W'(LANE), slot: SLOT_W'(slot), gen: '0};
  endfunction

  function automatic order_id_t transient_id(int count);
    return {1'b1, LANE_W'(LANE), (SLOT_W + GEN_W)'(count)};
  endfunction

  // ==========================================================================
  // Expected events, written out by hand
  // ==========================================================================

  function automatic int price_of(int instr, int level);
    return BASE[instr] + level;
  endfunction

  function automatic void expect_ack(int instr, bit side, order_id_t id, int qty);
    expected.push_back(hsm_lane_pkg::order_event(
                       EVT_ACK,
                       RSN_NONE,
                       side,
                       INSTR_W'(GLOBAL + instr),
                       SESSION_W'(AGG_SESSION),
                       id,
                       QTY_W'(qty),
                       CLIENT
                       ));
  endfunction

  function automatic void expect_cancel(int instr, bit side, order_id_t id, int qty, int reason);
    expected.push_back(hsm_lane_pkg::order_event(
                       EVT_CANCELLED,
                       REASON_W'(reason),
                       side,
                       INSTR_W'(GLOBAL + instr),
                       SESSION_W'(AGG_SESSION),
                       id,
                       QTY_W'(qty),
                       CLIENT
                       ));
  endfunction

  function automatic void expect_aggressor(int instr, bit side, order_id_t id, int qty, int leaves,
                                           int level);
    event_t e = '0;
    e.kind       = EVT_IMPLIED;
    e.aggressor  = 1'b1;
    e.side       = side;
    e.instrument = INSTR_W'(GLOBAL + instr);
    e.session    = SESSION_W'(AGG_SESSION);
    e.order_id   = id;
    e.quantity   = TOTAL_W'(qty);
    e.leaves     = QTY_W'(leaves);
    e.price      = PRICE_W'(price_of(instr, level));
    e.client_id  = CLIENT;
    expected.push_back(e);
  endfunction

  function automatic void expect_source(int instr, bit side, int slot, int qty, int leaves,
                                        int level);
    event_t e = '0;
    e.kind       = EVT_IMPLIED;
    e.side       = side;
    e.instrument = INSTR_W'(GLOBAL + instr);
    e.session    = SESSION_W'(REST_SESSION);
    e.order_id   = slot_id(slot);
    e.quantity   = TOTAL_W'(qty);
    e.leaves     = QTY_W'(leaves);
    e.price      = PRICE_W'(price_of(instr, level));
    expected.push_back(e);
  endfunction

  function automatic void expect_fill(int instr, bit side, order_id_t id, int slot, int qty,
                                      int leaves, int level, int contra_leaves);
    event_t e = '0;
    e.kind            = EVT_FILL;
    e.side            = side;
    e.instrument      = INSTR_W'(GLOBAL + instr);
    e.session         = SESSION_W'(AGG_SESSION);
    e.order_id        = id;
    e.quantity        = TOTAL_W'(qty);
    e.leaves          = QTY_W'(leaves);
    e.price           = PRICE_W'(price_of(instr, level));
    e.client_id       = CLIENT;
    e.contra_session  = SESSION_W'(REST_SESSION);
    e.contra_order_id = slot_id(slot);
    e.contra_leaves   = QTY_W'(contra_leaves);
    expected.push_back(e);
  endfunction

  function automatic void expect_level(int instr, bit side, int level, int visible);
    expected.push_back(
        hsm_lane_pkg::level_event(
        side, INSTR_W'(GLOBAL + instr), PRICE_W'(price_of(instr, level)), TOTAL_W'(visible)));
  endfunction

  function automatic string show(event_t e);
    return $sformatf(
        "kind %0d aggr %0d reason %0d side %0d instr %0d session %0d id %h qty %0d leaves %0d price %0d client %h contra %0d/%h/%0d",
        e.kind,
        e.aggressor,
        e.reason,
        e.side,
        e.instrument,
        e.session,
        e.order_id,
        e.quantity,
        e.leaves,
        $signed(
            e.price
        ),
        e.client_id,
        e.contra_session,
        e.contra_order_id,
        e.contra_leaves
    );
  endfunction

  // The last bit moves to the implied tops that close a message, so it is
  // not compared
  task automatic compare(string name);
    if (observed.size() != expected.size()) begin
      $error("%s: %0d events, %0d expected", name, observed.size(), expected.size());
      errors++;
    end
    for (int i = 0; i < observed.size() || i < expected.size(); i++) begin
      event_t got;
      if (i >= observed.size()) begin
        $error("%s: missing event %0d: %s", name, i, show(expected[i]));
        errors++;
        continue;
      end
      if (i >= expected.size()) begin
        $error("%s: extra event %0d: %s", name, i, show(observed[i]));
        errors++;
        continue;
      end
      got = observed[i];
      got.last = 1'b0;
      if (got !== expected[i]) begin
        $error("%s: event %0d\n  got  %s\n  want %s", name, i, show(observed[i]), show(expected[i]
               ));
        errors++;
      end else begin
        checked++;
      end
    end
  endtask

  function automatic longint first_of(evt_kind_e kind);
    foreach (observed[i]) begin
      if (observed[i].kind == kind) return observed_cycle[i] - taken_cycle;
    end
    return -1;
  endfunction

  // ==========================================================================
  // Cases
  // ==========================================================================

  initial begin
    // One implied fill, the IOC remainder cancelled
    reset_dut();
    send(add_cmd(FRONT, SIDE_SELL, 50, 10, REST_SESSION, REST_FIRM));
    send(add_cmd(BACK, SIDE_BUY, 40, 6, REST_SESSION, REST_FIRM));
    observed.delete();
    observed_cycle.delete();
    send(add_cmd(SPREAD, SIDE_BUY, 140, 8, AGG_SESSION, AGG_FIRM, TIF_IOC));
    expect_ack(SPREAD, SIDE_BUY, transient_id(0), 8);
    expect_aggressor(SPREAD, SIDE_BUY, transient_id(0), 6, 2, 138);
    expect_source(FRONT, SIDE_SELL, 0, 6, 4, 50);
    expect_source(BACK, SIDE_BUY, 1, 6, 0, 40);
    expect_level(BACK, SIDE_BUY, 40, 0);
    expect_level(FRONT, SIDE_SELL, 50, 4);
    expect_cancel(SPREAD, SIDE_BUY, transient_id(0), 2, CXL_IOC);
    compare("lane single");
    $display("lane: ACK %0d, first implied fill %0d cycles after the command is taken", first_of(
             EVT_ACK), first_of(EVT_IMPLIED));

    // Real levels around an implied one, the remainder rests
    reset_dut();
    send(add_cmd(SPREAD, SIDE_SELL, 137, 4, REST_SESSION, REST_FIRM));
    send(add_cmd(SPREAD, SIDE_SELL, 138, 4, REST_SESSION, REST_FIRM));
    send(add_cmd(SPREAD, SIDE_SELL, 139, 4, REST_SESSION, REST_FIRM));
    send(add_cmd(FRONT, SIDE_SELL, 50, 3, REST_SESSION, REST_FIRM));
    send(add_cmd(BACK, SIDE_BUY, 40, 100, REST_SESSION, REST_FIRM));
    observed.delete();
    observed_cycle.delete();
    send(add_cmd(SPREAD, SIDE_BUY, 139, 20, AGG_SESSION, AGG_FIRM));
    expect_ack(SPREAD, SIDE_BUY, slot_id(5), 20);
    expect_fill(SPREAD, SIDE_BUY, slot_id(5), 0, 4, 16, 137, 0);
    expect_level(SPREAD, SIDE_SELL, 137, 0);
    expect_fill(SPREAD, SIDE_BUY, slot_id(5), 1, 4, 12, 138, 0);
    expect_level(SPREAD, SIDE_SELL, 138, 0);
    expect_aggressor(SPREAD, SIDE_BUY, slot_id(5), 3, 9, 138);
    expect_source(FRONT, SIDE_SELL, 3, 3, 0, 50);
    expect_source(BACK, SIDE_BUY, 4, 3, 97, 40);
    expect_level(FRONT, SIDE_SELL, 50, 0);
    expect_level(BACK, SIDE_BUY, 40, 97);
    expect_fill(SPREAD, SIDE_BUY, slot_id(5), 2, 4, 5, 139, 0);
    expect_level(SPREAD, SIDE_SELL, 139, 0);
    expect_level(SPREAD, SIDE_BUY, 139, 5);
    compare("lane mixed");
    $display("lane: first real fill %0d cycles after the command is taken", first_of(EVT_FILL));

    // An FOK takes real liquidity only
    reset_dut();
    send(add_cmd(SPREAD, SIDE_SELL, 139, 4, REST_SESSION, REST_FIRM));
    send(add_cmd(FRONT, SIDE_SELL, 50, 3, REST_SESSION, REST_FIRM));
    send(add_cmd(BACK, SIDE_BUY, 40, 3, REST_SESSION, REST_FIRM));
    observed.delete();
    observed_cycle.delete();
    send(add_cmd(SPREAD, SIDE_BUY, 139, 4, AGG_SESSION, AGG_FIRM, TIF_FOK));
    expect_ack(SPREAD, SIDE_BUY, transient_id(0), 4);
    expect_fill(SPREAD, SIDE_BUY, transient_id(0), 0, 4, 0, 139, 0);
    expect_level(SPREAD, SIDE_SELL, 139, 0);
    compare("lane fok");

    // Steady fills through the event FIFO
    reset_dut();
    for (int i = 0; i < 6; i++) send(add_cmd(FRONT, SIDE_SELL, 50, 2, REST_SESSION, REST_FIRM));
    send(add_cmd(BACK, SIDE_BUY, 40, 100, REST_SESSION, REST_FIRM));
    observed.delete();
    observed_cycle.delete();
    send(add_cmd(SPREAD, SIDE_BUY, 140, 30, AGG_SESSION, AGG_FIRM, TIF_IOC));
    expect_ack(SPREAD, SIDE_BUY, transient_id(0), 30);
    for (int i = 0; i < 6; i++) begin
      expect_aggressor(SPREAD, SIDE_BUY, transient_id(0), 2, 28 - 2 * i, 138);
      expect_source(FRONT, SIDE_SELL, i, 2, 0, 50);
      expect_source(BACK, SIDE_BUY, 6, 2, 98 - 2 * i, 40);
    end
    expect_level(FRONT, SIDE_SELL, 50, 0);
    expect_level(BACK, SIDE_BUY, 40, 88);
    expect_cancel(SPREAD, SIDE_BUY, transient_id(0), 18, CXL_IOC);
    compare("lane steady");
    if (observed.size() > 7) begin
      $display("lane: implied fill to fill %0d cycles", observed_cycle[4] - observed_cycle[1]);
    end

    if (errors == 0 && checked > 0) begin
      $display("%0d checks", checked);
      $display("TEST PASSED");
    end else begin
      $display("%0d errors, %0d checks", errors, checked);
      $display("TEST FAILED");
    end
    $finish;
  end

endmodule
