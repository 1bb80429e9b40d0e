// ============================================================================
// tb_lane_relation.sv : lane with one spread relation, directed
// ============================================================================

module tb_lane_relation;

  import hsm_pkg::*;

  localparam int LANE = 1;
  localparam int INSTRS = 4;
  localparam int SLOTS = 256;
  localparam int WATCHDOG = 5000;

  // Front, back and spread of the relation, and one instrument outside it.
  // The bases give the relation an offset of 0.
  localparam int FRONT = 0;
  localparam int BACK = 1;
  localparam int SPREAD = 2;
  localparam int SINGLE = 3;

  localparam int GLOBAL[INSTRS] = '{10, 11, 12, 13};
  localparam int BASE[INSTRS] = '{1000, 1000, 0, 500};

  localparam int RESTING = 1;
  localparam int INCOMING = 2;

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
  // Commands
  // ==========================================================================

  lane_cmd_t pending[$];
  event_t expected[$];
  event_t observed[$];
  longint cycle = 0;
  longint taken[$];
  longint freed[$];
  longint tops_started[$];
  longint tops_ended[$];
  int gap = 0;
  int spacing = 0;
  int ready_percent = 100;
  int errors = 0;
  int checked = 0;

  function automatic lane_cmd_t blank_cmd(int unsigned instr);
    lane_cmd_t c;
    c             = '0;
    c.last        = 1'b1;
    c.match       = 1'b1;
    c.local_instr = LOCAL_INSTR_W'(instr);
    c.instrument  = INSTR_W'(GLOBAL[instr]);
    c.base        = PRICE_W'(BASE[instr]);
    return c;
  endfunction

  function automatic lane_cmd_t add_cmd(int unsigned instr, bit side, int unsigned level,
                                        int unsigned qty, int unsigned session,
                                        int unsigned tif = TIF_REST, bit post_only = 0);
    lane_cmd_t c = blank_cmd(instr);
    c.op        = CMD_ADD;
    c.side      = side;
    c.level     = LEVEL_W'(level);
    c.quantity  = QTY_W'(qty);
    c.session   = SESSION_W'(session);
    c.firm      = FIRM_W'(session);
    c.tif       = 2'(tif);
    c.post_only = post_only;
    c.client_id = CLIENT_ID_W'(64'h00C1_0000_0000 + 64'(cycle));
    return c;
  endfunction

  function automatic lane_cmd_t cancel_cmd(order_id_t id, int unsigned session);
    lane_cmd_t c = blank_cmd(0);
    c.op        = CMD_CANCEL;
    c.order_id  = id;
    c.session   = SESSION_W'(session);
    c.firm      = FIRM_W'(session);
    c.client_id = CLIENT_ID_W'(64'h00CA_0000_0000 + 64'(cycle));
    return c;
  endfunction

  function automatic lane_cmd_t replace_cmd(order_id_t id, int unsigned instr, bit side,
                                            int unsigned level, int unsigned qty,
                                            int unsigned session, bit post_only = 0);
    lane_cmd_t c = blank_cmd(instr);
    c.op        = CMD_REPLACE;
    c.order_id  = id;
    c.side      = side;
    c.level     = LEVEL_W'(level);
    c.quantity  = QTY_W'(qty);
    c.session   = SESSION_W'(session);
    c.firm      = FIRM_W'(session);
    c.post_only = post_only;
    c.client_id = CLIENT_ID_W'(64'h00CB_0000_0000 + 64'(cycle));
    return c;
  endfunction

  function automatic lane_cmd_t kill_cmd(int unsigned session);
    lane_cmd_t c = blank_cmd(0);
    c.op          = CMD_MASS_CANCEL;
    c.kill        = 1'b1;
    c.mass_target = SESSION_W'(session);
    return c;
  endfunction

  function automatic lane_cmd_t phase_cmd(int unsigned instr, bit open, bit last);
    lane_cmd_t c = blank_cmd(instr);
    c.op    = CMD_PHASE;
    c.match = open;
    c.last  = last;
    return c;
  endfunction

  function automatic lane_cmd_t uncross_cmd(int unsigned instr, int reference);
    lane_cmd_t c = blank_cmd(instr);
    c.op        = CMD_UNCROSS;
    c.ref_price = PRICE_W'(reference);
    return c;
  endfunction

  function automatic lane_cmd_t end_cmd();
    lane_cmd_t c = blank_cmd(0);
    c.op = CMD_END;
    return c;
  endfunction

  function automatic order_id_t slot_id(int unsigned slot, int unsigned gen = 0);
    order_id_t id;
    id.transient = 1'b0;
    id.lane      = LANE_W'(LANE);
    id.slot      = SLOT_W'(slot);
    id.gen       = GEN_W'(gen);
    return id;
  endfunction

  function automatic order_id_t transient_id(int unsigned count);
    return {1'b1, LANE_W'(LANE), (SLOT_W + GEN_W)'(count)};
  endfunction

  always @(posedge clk) begin
    cycle++;
    if (!rst_n) begin
      cmd_if.valid <= 1'b0;
    end else begin
      if (cmd_if.valid && cmd_if.ready) begin
        void'(pending.pop_front());
        gap = spacing;
      end
      if (gap > 0) begin
        gap--;
        cmd_if.valid <= 1'b0;
      end else if (pending.size() != 0) begin
        cmd_if.valid <= 1'b1;
        cmd_if.cmd   <= pending[0];
      end else begin
        cmd_if.valid <= 1'b0;
      end
    end
  end

  always @(posedge clk) begin
    evt_if.ready <= rst_n && ($urandom_range(99) < ready_percent);
    if (rst_n && evt_if.valid && evt_if.ready) observed.push_back(evt_if.evt);
    if (rst_n && u_dut.in_valid && u_dut.in_ready) taken.push_back(cycle);
    if (rst_n && u_dut.u_matcher.u_command.state != 0 && u_dut.u_matcher.u_command.state_n == 0)
      freed.push_back(cycle);
    if (rst_n && u_dut.u_implied.u_tops.starting) tops_started.push_back(cycle);
    if (rst_n && u_dut.implied.tops_done) tops_ended.push_back(cycle);
  end

  // ==========================================================================
  // Expected events, worked out by hand
  // ==========================================================================

  function automatic event_t order_evt(evt_kind_e kind, int unsigned reason, bit side,
                                       int unsigned instr, int unsigned session, order_id_t id,
                                       int unsigned qty, lane_cmd_t c);
    event_t e = '0;
    e.kind       = kind;
    e.reason     = REASON_W'(reason);
    e.side       = side;
    e.instrument = INSTR_W'(GLOBAL[instr]);
    e.session    = SESSION_W'(session);
    e.order_id   = id;
    e.quantity   = TOTAL_W'(qty);
    e.client_id  = c.client_id;
    return e;
  endfunction

  function automatic event_t level_evt(int unsigned instr, bit side, int unsigned level,
                                       int unsigned total);
    event_t e = '0;
    e.kind       = EVT_LEVEL;
    e.side       = side;
    e.instrument = INSTR_W'(GLOBAL[instr]);
    e.price      = PRICE_W'(BASE[instr] + level);
    e.quantity   = TOTAL_W'(total);
    return e;
  endfunction

  function automatic event_t implied_evt(
      bit aggressor, bit side, int unsigned instr, int unsigned session, order_id_t id,
      int unsigned qty, int unsigned leaves, int price, logic [CLIENT_ID_W-1:0] client);
    event_t e = '0;
    e.kind       = EVT_IMPLIED;
    e.aggressor  = aggressor;
    e.side       = side;
    e.instrument = INSTR_W'(GLOBAL[instr]);
    e.session    = SESSION_W'(session);
    e.order_id   = id;
    e.quantity   = TOTAL_W'(qty);
    e.leaves     = QTY_W'(leaves);
    e.price      = PRICE_W'(price);
    e.client_id  = client;
    return e;
  endfunction

  function automatic implied_top_t top(int unsigned instr, bit side, bit exists = 0,
                                       int unsigned level = 0, int unsigned qty = 0);
    implied_top_t t;
    t.instrument = INSTR_W'(GLOBAL[instr]);
    t.side       = side;
    t.exists     = exists;
    t.level      = LEVEL_W'(level);
    t.quantity   = TOTAL_W'(qty);
    return t;
  endfunction

  function automatic event_t tops_evt(implied_top_t first, bit two = 0, implied_top_t second = '0);
    implied_pair_t pair;
    pair.first  = first;
    pair.two    = two;
    pair.second = two ? second : '0;
    return implied_top_event(pair, 1'b0);
  endfunction

  // The last expected event closes the message
  function automatic void close_message();
    expected[$].last = 1'b1;
  endfunction

  function automatic void expect_none();
    event_t e = '0;
    e.kind = EVT_NONE;
    e.last = 1'b1;
    expected.push_back(e);
  endfunction

  function automatic string show(event_t e);
    return $sformatf(
        "kind %0d last %0d agg %0d reason %0d side %0d instr %0d session %0d id %h qty %0d leaves %0d price %0d client %h low %h",
        e.kind,
        e.last,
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
        event_implied_pair(
            e
        )
    );
  endfunction

  // ==========================================================================
  // Helpers
  // ==========================================================================

  longint last_progress = 0;

  always @(posedge clk) begin
    if ((evt_if.valid && evt_if.ready) || (cmd_if.valid && cmd_if.ready)) last_progress = cycle;
    if (rst_n && cycle - last_progress > WATCHDOG) begin
      $error("watchdog: %0d commands and %0d events outstanding", pending.size(),
             expected.size() - observed.size());
      $fatal(1, "TEST FAILED");
    end
  end

  task automatic drain();
    while (pending.size() != 0 || cmd_if.valid || u_dut.in_valid ||
           u_dut.u_matcher.u_command.state != 0 || u_dut.u_matcher.post_valid ||
           u_dut.u_matcher.end_pending || u_dut.u_matcher.hold_valid || evt_if.valid)
      @(posedge clk);
    repeat (4) @(posedge clk);
  endtask

  task automatic run(lane_cmd_t c);
    pending.push_back(c);
    drain();
  endtask

  task automatic compare(string step);
    if (observed.size() != expected.size()) begin
      $error("%s: %0d events, %0d expected", step, observed.size(), expected.size());
      errors++;
    end
    for (int i = 0; i < observed.size() && i < expected.size(); i++) begin
      if (observed[i] !== expected[i]) begin
        $error("%s: event %0d\n  got  %s\n  want %s", step, i, show(observed[i]), show(expected[i]
               ));
        errors++;
      end
      checked++;
    end
    observed.delete();
    expected.delete();
  endtask

  task automatic reset_dut();
    relation_cfg_t rel;
    rst_n <= 1'b0;
    cmd_if.cfg_write <= 1'b0;
    cmd_if.cfg_relation <= 1'b0;
    cmd_if.cfg_rel <= '0;
    repeat (4) @(posedge clk);
    rst_n <= 1'b1;
    @(posedge clk);
    for (int i = 0; i < INSTRS; i++) begin
      cmd_if.cfg_write      <= 1'b1;
      cmd_if.cfg_local      <= LOCAL_INSTR_W'(i);
      cmd_if.cfg_instrument <= INSTR_W'(GLOBAL[i]);
      cmd_if.cfg_base       <= PRICE_W'(BASE[i]);
      @(posedge clk);
    end
    cmd_if.cfg_write <= 1'b0;
    rel              = '0;
    rel.add          = 1'b1;
    rel.spread_local = LOCAL_INSTR_W'(SPREAD);
    rel.front_local  = LOCAL_INSTR_W'(FRONT);
    rel.back_local   = LOCAL_INSTR_W'(BACK);
    rel.spread       = INSTR_W'(GLOBAL[SPREAD]);
    rel.front        = INSTR_W'(GLOBAL[FRONT]);
    rel.back         = INSTR_W'(GLOBAL[BACK]);
    rel.spread_base  = PRICE_W'(BASE[SPREAD]);
    rel.front_base   = PRICE_W'(BASE[FRONT]);
    rel.back_base    = PRICE_W'(BASE[BACK]);
    rel.offset       = REL_OFFSET_W'(BASE[FRONT] - BASE[BACK] - BASE[SPREAD]);
    cmd_if.cfg_relation <= 1'b1;
    cmd_if.cfg_rel      <= rel;
    @(posedge clk);
    cmd_if.cfg_relation <= 1'b0;
    repeat (8) @(posedge clk);
  endtask

  // Cycles from a command taken to the cycle that could take the next one,
  // the part of them in the tops step, and the book RAM accesses
  task automatic measure(string name, lane_cmd_t c, int limit);
    int cycles;
    int tops;
    longint unsigned start;
    longint unsigned accesses;
    taken.delete();
    freed.delete();
    tops_started.delete();
    tops_ended.delete();
    start = hsm_ram_stats_pkg::total("u_store.g_banks") +
        hsm_ram_stats_pkg::total("u_ladder.g_banks");
    run(c);
    accesses = hsm_ram_stats_pkg::total("u_store.g_banks") +
        hsm_ram_stats_pkg::total("u_ladder.g_banks") - start;
    cycles = (taken.size() != 0 && freed.size() != 0) ? int'(freed[0] - taken[0]) : -1;
    tops = (tops_started.size() != 0 && tops_ended.size() != 0) ?
        int'(tops_ended[0] - tops_started[0] + 1) : 0;
    if (spacing != 0 || ready_percent != 100) return;
    $display("%s: %0d cycles, %0d in the tops step, %0d book accesses", name, cycles, tops,
             accesses);
    if (limit > 0 && (cycles < 0 || cycles > limit)) begin
      $error("%s takes %0d cycles, target %0d", name, cycles, limit);
      errors++;
    end
  endtask

  // ==========================================================================
  // Directed sequence
  // ==========================================================================

  // Each step with its events worked out by hand. F is the front, K the
  // back and S the spread, so the implied S bid is F bid - K ask and the
  // F ask is S ask + K ask (levels, offset 0).
  task automatic test_relation(bit with_fill);
    lane_cmd_t c;
    lane_cmd_t d;

    // Front and back open in one message, then the spread by its uncross.
    // The relation is active only after the uncross, with empty books, so
    // no top changes.
    pending.push_back(phase_cmd(FRONT, 1, 0));
    pending.push_back(phase_cmd(BACK, 1, 0));
    pending.push_back(end_cmd());
    drain();
    expect_none();
    compare("open front and back");

    c = uncross_cmd(SPREAD, 0);
    run(c);
    expected.push_back(order_evt(EVT_AUCTION, 0, 0, SPREAD, 0, '0, 0, '0));
    expected[$].client_id = '0;
    close_message();
    compare("open spread");

    // K ask 3 (7): no implied price yet
    c = add_cmd(BACK, SIDE_SELL, 3, 7, RESTING);
    run(c);
    expected.push_back(order_evt(EVT_ACK, 0, SIDE_SELL, BACK, RESTING, slot_id(0), 7, c));
    expected.push_back(level_evt(BACK, SIDE_SELL, 3, 7));
    close_message();
    compare("back ask");

    // F bid 10 (5): S bid 10 - 3 = 7, quantity min(5, 7)
    c = add_cmd(FRONT, SIDE_BUY, 10, 5, RESTING);
    measure("add at a new best, instrument in a relation", c, 0);
    expected.push_back(order_evt(EVT_ACK, 0, SIDE_BUY, FRONT, RESTING, slot_id(1), 5, c));
    expected.push_back(level_evt(FRONT, SIDE_BUY, 10, 5));
    expected.push_back(tops_evt(top(SPREAD, SIDE_BUY, 1, 7, 5)));
    close_message();
    compare("front bid");

    // Post-only S sell at 6 reaches the implied bid only
    c = add_cmd(SPREAD, SIDE_SELL, 6, 1, INCOMING, TIF_REST, 1);
    run(c);
    expected.push_back(order_evt(EVT_REJECT, RSN_POST_ONLY, SIDE_SELL, SPREAD, INCOMING, '0, 1, c));
    close_message();
    compare("post-only on implied");

    // An FOK sees real liquidity only, and S has none
    c = add_cmd(SPREAD, SIDE_SELL, 6, 1, INCOMING, TIF_FOK);
    run(c);
    expected.push_back(order_evt(EVT_ACK, 0, SIDE_SELL, SPREAD, INCOMING, transient_id(0), 1, c));
    expected.push_back(order_evt(
                       EVT_CANCELLED, CXL_FOK, SIDE_SELL, SPREAD, INCOMING, transient_id(0), 1, c));
    close_message();
    compare("FOK on implied");

    // K ask 2 (4): S bid 8, quantity 4
    c = add_cmd(BACK, SIDE_SELL, 2, 4, RESTING);
    run(c);
    expected.push_back(order_evt(EVT_ACK, 0, SIDE_SELL, BACK, RESTING, slot_id(2), 4, c));
    expected.push_back(level_evt(BACK, SIDE_SELL, 2, 4));
    expected.push_back(tops_evt(top(SPREAD, SIDE_BUY, 1, 8, 4)));
    close_message();
    compare("back ask again");

    // Back to back: F bid 11 (6) gives S bid 11 - 2 = 9 (4), then K ask
    // 1 (9) gives 10 (6). The first message publishes from the book it left.
    c = add_cmd(FRONT, SIDE_BUY, 11, 6, RESTING);
    d = add_cmd(BACK, SIDE_SELL, 1, 9, RESTING);
    pending.push_back(c);
    pending.push_back(d);
    drain();
    expected.push_back(order_evt(EVT_ACK, 0, SIDE_BUY, FRONT, RESTING, slot_id(3), 6, c));
    expected.push_back(level_evt(FRONT, SIDE_BUY, 11, 6));
    expected.push_back(tops_evt(top(SPREAD, SIDE_BUY, 1, 9, 4)));
    close_message();
    expected.push_back(order_evt(EVT_ACK, 0, SIDE_SELL, BACK, RESTING, slot_id(4), 9, d));
    expected.push_back(level_evt(BACK, SIDE_SELL, 1, 9));
    expected.push_back(tops_evt(top(SPREAD, SIDE_BUY, 1, 10, 6)));
    close_message();
    compare("back to back");

    // Cancel of the K best empties it: S bid back to 9 (4)
    c = cancel_cmd(slot_id(4), RESTING);
    d = add_cmd(SINGLE, SIDE_BUY, 40, 1, RESTING);
    measure("cancel emptying a best level, instrument in a relation", c, 0);
    run(d);
    expected.push_back(order_evt(
                       EVT_CANCELLED, CXL_REQUESTED, SIDE_SELL, BACK, RESTING, slot_id(4), 9, c));
    expected.push_back(level_evt(BACK, SIDE_SELL, 1, 0));
    expected.push_back(tops_evt(top(SPREAD, SIDE_BUY, 1, 9, 4)));
    close_message();
    expected.push_back(order_evt(EVT_ACK, 0, SIDE_BUY, SINGLE, RESTING, slot_id(5), 1, d));
    expected.push_back(level_evt(SINGLE, SIDE_BUY, 40, 1));
    close_message();
    compare("cancel of best");

    // Adds of F away from its best change no top
    c = add_cmd(FRONT, SIDE_BUY, 5, 1, RESTING);
    d = add_cmd(FRONT, SIDE_BUY, 5, 2, RESTING);
    measure("add behind the best, instrument in a relation", c, 4);
    measure("add behind the best to an occupied level", d, 4);
    expected.push_back(order_evt(EVT_ACK, 0, SIDE_BUY, FRONT, RESTING, slot_id(6), 1, c));
    expected.push_back(level_evt(FRONT, SIDE_BUY, 5, 1));
    close_message();
    expected.push_back(order_evt(EVT_ACK, 0, SIDE_BUY, FRONT, RESTING, slot_id(7), 2, d));
    expected.push_back(level_evt(FRONT, SIDE_BUY, 5, 3));
    close_message();
    compare("adds away from best");

    // K leaves OPEN: the relation ends and the S bid goes to none
    run(phase_cmd(BACK, 0, 1));
    expected.push_back(tops_evt(top(SPREAD, SIDE_BUY)));
    close_message();
    compare("back halted");

    // S ask 6 (2) rests, the relation being inactive
    c = add_cmd(SPREAD, SIDE_SELL, 6, 2, RESTING);
    run(c);
    expected.push_back(order_evt(EVT_ACK, 0, SIDE_SELL, SPREAD, RESTING, slot_id(8), 2, c));
    expected.push_back(level_evt(SPREAD, SIDE_SELL, 6, 2));
    close_message();
    compare("spread ask");

    // K reopens by its uncross (no cross). Tops in instrument order: F ask
    // 6 + 2 = 8 (2), K bid 11 - 6 = 5 (2), S bid 11 - 2 = 9 (4). The F ask
    // crosses the real F bid, which the rules allow.
    c = uncross_cmd(BACK, 1000);
    run(c);
    expected.push_back(order_evt(EVT_AUCTION, 0, 0, BACK, 0, '0, 0, '0));
    expected[$].client_id = '0;
    expected[$].price = PRICE_W'(1000);
    expected.push_back(tops_evt(top(FRONT, SIDE_SELL, 1, 8, 2), 1, top(BACK, SIDE_BUY, 1, 5, 2)));
    expected.push_back(tops_evt(top(SPREAD, SIDE_BUY, 1, 9, 4)));
    close_message();
    compare("back reopened");

    // Post-only replace of the S ask to 9 reaches the implied bid only
    c = replace_cmd(slot_id(8), SPREAD, SIDE_SELL, 9, 2, RESTING, 1);
    run(c);
    expected.push_back(order_evt(
                       EVT_REJECT, RSN_POST_ONLY, SIDE_SELL, SPREAD, RESTING, slot_id(8), 2, c));
    close_message();
    compare("post-only replace on implied");

    if (with_fill) begin
      // S sell 9 (1) trades with the implied bid 9: F head slot 3 at 11 and
      // K head slot 2 at 2, then the S bid is 9 (3)
      c = add_cmd(SPREAD, SIDE_SELL, 9, 1, INCOMING);
      run(c);
      expected.push_back(order_evt(EVT_ACK, 0, SIDE_SELL, SPREAD, INCOMING, slot_id(9), 1, c));
      expected.push_back(implied_evt(
                         1, SIDE_SELL, SPREAD, INCOMING, slot_id(9), 1, 0, 9, c.client_id));
      expected.push_back(implied_evt(0, SIDE_BUY, FRONT, RESTING, slot_id(3), 1, 5, 1011, '0));
      expected.push_back(implied_evt(0, SIDE_SELL, BACK, RESTING, slot_id(2), 1, 3, 1002, '0));
      expected.push_back(level_evt(FRONT, SIDE_BUY, 11, 5));
      expected.push_back(level_evt(BACK, SIDE_SELL, 2, 3));
      expected.push_back(tops_evt(top(SPREAD, SIDE_BUY, 1, 9, 3)));
      close_message();
      compare("implied fill");

      // The S ask moves to 9 and trades with the implied bid: F head slot 3
      // (5 left) and K head slot 2 (3 left). S ask empties, so the F ask and
      // K bid go to none, and the S bid is 9 (1).
      c = replace_cmd(slot_id(8), SPREAD, SIDE_SELL, 9, 2, RESTING);
      run(c);
      expected.push_back(order_evt(EVT_REPLACED, 0, SIDE_SELL, SPREAD, RESTING, slot_id(8), 2, c));
      expected.push_back(level_evt(SPREAD, SIDE_SELL, 6, 0));
      expected.push_back(implied_evt(1, SIDE_SELL, SPREAD, RESTING, slot_id(8), 2, 0, 9, c.client_id
                         ));
      expected.push_back(implied_evt(0, SIDE_BUY, FRONT, RESTING, slot_id(3), 2, 3, 1011, '0));
      expected.push_back(implied_evt(0, SIDE_SELL, BACK, RESTING, slot_id(2), 2, 1, 1002, '0));
      expected.push_back(level_evt(FRONT, SIDE_BUY, 11, 3));
      expected.push_back(level_evt(BACK, SIDE_SELL, 2, 1));
      expected.push_back(tops_evt(top(FRONT, SIDE_SELL), 1, top(BACK, SIDE_BUY)));
      expected.push_back(tops_evt(top(SPREAD, SIDE_BUY, 1, 9, 1)));
      close_message();
      compare("moved replace on implied");
    end

    // A kill cancels in slot order and publishes the tops once at its end
    run(kill_cmd(RESTING));
    expect_kill(0, BACK, SIDE_SELL, 3, 7, 0);
    expect_kill(1, FRONT, SIDE_BUY, 10, 5, 0);
    expect_kill(2, BACK, SIDE_SELL, 2, with_fill ? 1 : 4, 0);
    expect_kill(3, FRONT, SIDE_BUY, 11, with_fill ? 3 : 6, 0);
    expect_kill(5, SINGLE, SIDE_BUY, 40, 1, 0);
    expect_kill(6, FRONT, SIDE_BUY, 5, 1, 2);
    expect_kill(7, FRONT, SIDE_BUY, 5, 2, 0);
    if (!with_fill) begin
      expect_kill(8, SPREAD, SIDE_SELL, 6, 2, 0);
      expected.push_back(tops_evt(top(FRONT, SIDE_SELL), 1, top(BACK, SIDE_BUY)));
    end
    expected.push_back(tops_evt(top(SPREAD, SIDE_BUY)));
    close_message();
    compare("kill");
  endtask

  function automatic void expect_kill(int unsigned slot, int unsigned instr, bit side,
                                      int unsigned level, int unsigned qty, int unsigned left);
    event_t e = '0;
    e.kind       = EVT_CANCELLED;
    e.reason     = CXL_KILL;
    e.side       = side;
    e.instrument = INSTR_W'(GLOBAL[instr]);
    e.session    = SESSION_W'(RESTING);
    e.order_id   = slot_id(slot);
    e.quantity   = TOTAL_W'(qty);
    expected.push_back(e);
    expected.push_back(level_evt(instr, side, level, left));
  endfunction

  initial begin
    string name;
    name = "relation";
    void'($value$plusargs("TEST=%s", name));
    void'($value$plusargs("SPACING=%d", spacing));
    void'($value$plusargs("READY=%d", ready_percent));
    evt_if.ready = 1'b0;
    reset_dut();
    case (name)
      "relation": test_relation(0);
      "fill":     test_relation(1);
      default: begin
        $error("unknown test %s", name);
        errors++;
      end
    endcase
    drain();
    if (observed.size() != 0) begin
      $error("%0d events after the last step", observed.size());
      errors++;
    end
    $display("%s: %0d events checked, spacing %0d, event readiness %0d%%", name, checked, spacing,
             ready_percent);
    if (checked == 0) begin
      $error("no event was checked");
      errors++;
    end
    if (errors == 0) $display("TEST PASSED");
    else $error("TEST FAILED with %0d errors", errors);
    $finish;
  end

endmodule
