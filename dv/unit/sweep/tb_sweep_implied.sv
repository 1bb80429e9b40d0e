// ============================================================================
// tb_sweep_implied.sv : directed implied fills of the sweep engine
// ============================================================================

module tb_sweep_implied;

  import hsm_pkg::*;
  import hsm_lane_pkg::*;

  localparam int LANE = 1;
  localparam int SLOTS = 64;
  localparam int INSTRS = 8;
  localparam int WATCHDOG = 2000;

  // Relations S = F - K (SPREAD, FRONT, BACK) and T = G - F (SPREAD_TWO,
  // FRONT_TWO, FRONT), and an outright X in no relation
  localparam int SPREAD = 0;
  localparam int FRONT = 1;
  localparam int BACK = 2;
  localparam int OTHER = 3;
  localparam int SPREAD_TWO = 4;
  localparam int FRONT_TWO = 5;
  localparam int BASE[INSTRS] = '{-128, 1000, 1000, 2000, -128, 1000, 0, 0};
  localparam int RELATIONS = 2;
  localparam int REL_SPREAD[RELATIONS] = '{SPREAD, SPREAD_TWO};
  localparam int REL_FRONT[RELATIONS] = '{FRONT, FRONT_TWO};
  localparam int REL_BACK[RELATIONS] = '{BACK, FRONT};
  localparam int GLOBAL = 200;

  localparam int AGG_SESSION = 7;
  localparam int AGG_FIRM = 70;
  localparam int REST_SESSION = 3;
  localparam int REST_FIRM = 30;
  localparam logic [CLIENT_ID_W-1:0] CLIENT = 48'h1234_5678_9ABC;
  localparam order_id_t AGG_ID = '{
      transient: 1'b1,
      lane: LANE_W'(LANE),
      slot: 15'd9,
      gen: 8'd0
  };

  logic clk = 1'b0;
  logic rst_n = 1'b0;

  always #1 clk = !clk;

  // ==========================================================================
  // Book, sweep and port sharing
  // ==========================================================================

  hsm_store_if store ();
  hsm_ladder_if ladder ();
  hsm_store_if sweep_store ();
  hsm_ladder_if sweep_ladder ();
  hsm_sweep_if sweep ();
  hsm_implied_if implied ();

  logic go;
  logic go_random;
  int   go_percent = 100;

  assign go = go_random && store.write_room && ladder.write_room;

  hsm_order_store #(
      .LANE_SLOTS(SLOTS)
  ) u_store (
      .clk      (clk),
      .rst_n    (rst_n),
      .port     (store),
      .occupancy()
  );

  hsm_price_ladder #(
      .LANE_INSTRUMENTS(INSTRS)
  ) u_ladder (
      .clk           (clk),
      .rst_n         (rst_n),
      .port          (ladder),
      .cfg_write     (1'b0),
      .cfg_local     ('0),
      .cfg_instrument('0),
      .cfg_base      ('0),
      .forward_best  (1'b0),
      .forward_instr ('0),
      .forward_side  (1'b0),
      .forward_value ('0)
  );

  hsm_sweep #(
      .LANE(LANE)
  ) u_sweep (
      .clk    (clk),
      .rst_n  (rst_n),
      .go     (go),
      .sweep  (sweep),
      .store  (sweep_store),
      .ladder (sweep_ladder),
      .implied(implied)
  );

  // Requests of the testbench, which stands for the command engine
  logic                        tb_read;
  logic    [       SLOT_W-1:0] tb_read_slot;
  logic                        tb_write;
  logic    [       SLOT_W-1:0] tb_write_slot;
  logic    [   REC_SLICES-1:0] tb_write_mask;
  record_t                     tb_write_record;
  logic                        tb_valid_set;
  logic    [       SLOT_W-1:0] tb_valid_slot;
  logic                        tb_alloc;
  logic                        tb_level_read;
  logic                        tb_level_write;
  logic    [LOCAL_INSTR_W-1:0] tb_level_instr;
  logic                        tb_level_side;
  logic    [      LEVEL_W-1:0] tb_level_index;
  level_t                      tb_level_entry;
  logic                        tb_bit_write;
  logic                        tb_bit_value;
  logic                        tb_best_write;
  best_t                       tb_best_value;
  logic    [LOCAL_INSTR_W-1:0] tb_best_instr;
  logic                        sweep_owns;

  always_comb begin
    store.flag_read      = 1'b0;
    store.flag_slot      = '0;
    store.valid_set      = tb_valid_set;
    store.valid_set_slot = tb_valid_slot;
    store.alloc_take     = tb_alloc;
    store.transient_take = 1'b0;
    store.scan_read      = 1'b0;
    store.scan_row       = '0;
    store.quad_read      = 1'b0;
    store.quad_base      = '0;
    store.quad_mask      = '0;
    ladder.read_occupied = 1'b0;
    ladder.quad_read     = 1'b0;
    ladder.quad_mask     = '0;
    ladder.quad_instr    = '0;
    ladder.quad_side     = 1'b0;
    ladder.quad_level    = '{default: '0};
    ladder.best_instr    = tb_best_instr;
    ladder.table_read    = 1'b0;
    ladder.table_instr   = '0;
    if (sweep_owns) begin
      store.read              = sweep_store.read;
      store.read_slot         = sweep.head_read ? ladder.read_entry.head : sweep_store.read_slot;
      store.write             = sweep_store.write;
      store.write_slot        = sweep_store.write_slot;
      store.write_mask        = sweep_store.write_mask;
      store.write_record      = sweep_store.write_record;
      store.valid_clear       = sweep_store.valid_clear;
      store.valid_clear_slot  = sweep_store.valid_clear_slot;
      store.free_push         = sweep_store.free_push;
      store.free_entry        = sweep_store.free_entry;
      ladder.read             = sweep_ladder.read;
      ladder.read_instr       = sweep_ladder.read_instr;
      ladder.read_side        = sweep_ladder.read_side;
      ladder.read_level       = sweep_ladder.read_level;
      ladder.write            = sweep_ladder.write;
      ladder.write_instr      = sweep_ladder.write_instr;
      ladder.write_side       = sweep_ladder.write_side;
      ladder.write_level      = sweep_ladder.write_level;
      ladder.write_entry      = sweep_ladder.write_entry;
      ladder.row_read         = sweep_ladder.row_read;
      ladder.row_instr        = sweep_ladder.row_instr;
      ladder.row_side         = sweep_ladder.row_side;
      ladder.row_level        = sweep_ladder.row_level;
      ladder.bit_write        = sweep_ladder.bit_write;
      ladder.bit_value        = sweep_ladder.bit_value;
      ladder.bit_instr        = sweep_ladder.bit_instr;
      ladder.bit_side         = sweep_ladder.bit_side;
      ladder.bit_level        = sweep_ladder.bit_level;
      ladder.best_write       = sweep_ladder.best_write;
      ladder.best_write_instr = sweep_ladder.best_write_instr;
      ladder.best_write_side  = sweep_ladder.best_write_side;
      ladder.best_write_value = sweep_ladder.best_write_value;
    end else begin
      store.read              = tb_read;
      store.read_slot         = tb_read_slot;
      store.write             = tb_write;
      store.write_slot        = tb_write_slot;
      store.write_mask        = tb_write_mask;
      store.write_record      = tb_write_record;
      store.valid_clear       = 1'b0;
      store.valid_clear_slot  = '0;
      store.free_push         = 1'b0;
      store.free_entry        = '0;
      ladder.read             = tb_level_read;
      ladder.read_instr       = tb_level_instr;
      ladder.read_side        = tb_level_side;
      ladder.read_level       = tb_level_index;
      ladder.write            = tb_level_write;
      ladder.write_instr      = tb_level_instr;
      ladder.write_side       = tb_level_side;
      ladder.write_level      = tb_level_index;
      ladder.write_entry      = tb_level_entry;
      ladder.row_read         = 1'b0;
      ladder.row_instr        = tb_level_instr;
      ladder.row_side         = tb_level_side;
      ladder.row_level        = tb_level_index;
      ladder.bit_write        = tb_bit_write;
      ladder.bit_value        = tb_bit_value;
      ladder.bit_instr        = tb_level_instr;
      ladder.bit_side         = tb_level_side;
      ladder.bit_level        = tb_level_index;
      ladder.best_write       = tb_best_write;
      ladder.best_write_instr = tb_level_instr;
      ladder.best_write_side  = tb_level_side;
      ladder.best_write_value = tb_best_value;
    end
  end

  assign sweep_store.read_record      = store.read_record;
  assign sweep_store.read_valid       = store.read_valid;
  assign sweep_store.write_room       = store.write_room;
  assign sweep_store.alloc_valid      = store.alloc_valid;
  assign sweep_store.alloc_none       = store.alloc_none;
  assign sweep_store.alloc_entry      = store.alloc_entry;
  assign sweep_store.transient_count  = store.transient_count;
  assign sweep_store.scan_bits        = store.scan_bits;
  assign sweep_store.quad_records     = store.quad_records;
  assign sweep_ladder.read_entry      = ladder.read_entry;
  assign sweep_ladder.write_room      = ladder.write_room;
  assign sweep_ladder.quad_entries    = ladder.quad_entries;
  assign sweep_ladder.row_occupied    = ladder.row_occupied;
  assign sweep_ladder.row_found       = ladder.row_found;
  assign sweep_ladder.row_found_level = ladder.row_found_level;
  assign sweep_ladder.row_bits        = ladder.row_bits;
  assign sweep_ladder.best_buy        = ladder.best_buy;
  assign sweep_ladder.best_sell       = ladder.best_sell;
  assign sweep_ladder.table_entry     = ladder.table_entry;

  // ==========================================================================
  // Implied candidate of the one relation, from the best prices
  // ==========================================================================

  // The best prices as written on the ladder port. The candidate reflects
  // the writes of two cycles back, the instrument of the cycle before and
  // the side of the same cycle, as the implied unit does. The command
  // engine shows the instrument on its lookup from the cycle the command
  // is taken.
  best_t best_now[INSTRS][2];
  best_t best_seen[INSTRS][2];
  logic [LOCAL_INSTR_W-1:0] cand_instr_seen;

  assign implied.look_instr = sweep.instr;

  always @(posedge clk) begin
    if (!rst_n) begin
      foreach (best_now[i, s]) best_now[i][s] <= '0;
    end else if (ladder.best_write) begin
      best_now[ladder.best_write_instr][ladder.best_write_side] <= ladder.best_write_value;
    end
    best_seen <= best_now;
    cand_instr_seen <= implied.cand_instr;
  end

  function automatic implied_source_t source_of(int instr, bit side);
    implied_source_t src;
    src.instr      = LOCAL_INSTR_W'(instr);
    src.side       = side;
    src.level      = best_seen[instr][side].level;
    src.instrument = INSTR_W'(GLOBAL + instr);
    src.base       = PRICE_W'(BASE[instr]);
    return src;
  endfunction

  // Levels of the implied price table, with the sources in fill order. The
  // better price wins, and the lower spread number at equal price.
  always_comb begin
    bit ask;
    bit found;
    ask                    = implied.cand_side == SIDE_BUY;
    found                  = 1'b0;
    implied.cand_valid     = 1'b0;
    implied.cand_level     = '0;
    implied.cand_source[0] = '0;
    implied.cand_source[1] = '0;
    for (int r = 0; r < RELATIONS; r++) begin
      int target;
      int first_instr;
      int second_instr;
      bit first_side;
      bit second_side;
      int level;
      int offset;
      bit member;
      target = int'(cand_instr_seen);
      offset = BASE[REL_FRONT[r]] - BASE[REL_BACK[r]] - BASE[REL_SPREAD[r]];
      first_side = ask ? SIDE_SELL : SIDE_BUY;
      second_side = ask ? SIDE_BUY : SIDE_SELL;
      member = 1'b1;
      first_instr = REL_FRONT[r];
      second_instr = REL_BACK[r];
      if (target == REL_SPREAD[r]) begin
        level = int'(best_seen[first_instr][first_side].level) -
            int'(best_seen[second_instr][second_side].level) + offset;
      end else if (target == REL_FRONT[r]) begin
        first_instr = REL_SPREAD[r];
        second_side = first_side;
        level = int'(best_seen[first_instr][first_side].level) +
            int'(best_seen[second_instr][second_side].level) - offset;
      end else if (target == REL_BACK[r]) begin
        second_instr = REL_SPREAD[r];
        level = int'(best_seen[first_instr][first_side].level) -
            int'(best_seen[second_instr][second_side].level) + offset;
      end else begin
        member = 1'b0;
        level  = 0;
      end
      if (member && best_seen[first_instr][first_side].valid &&
          best_seen[second_instr][second_side].valid && (level >= 0) && (level <= 255) &&
          (!found || (ask ? (level < int'(implied.cand_level)) :
                            (level > int'(implied.cand_level))))) begin
        found = 1'b1;
        implied.cand_valid = 1'b1;
        implied.cand_level = LEVEL_W'(level);
        implied.cand_source[0] = source_of(first_instr, first_side);
        implied.cand_source[1] = source_of(second_instr, second_side);
      end
    end
  end

  // ==========================================================================
  // Event and release monitor
  // ==========================================================================

  longint cycle = 0;
  event_t observed[$];
  longint observed_cycle[$];
  free_entry_t freed[$];
  event_t expected[$];
  int errors = 0;
  int checked = 0;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    go_random <= $urandom_range(99) < go_percent;
    if (rst_n && sweep.emit) begin
      observed.push_back(sweep.evt);
      observed_cycle.push_back(cycle);
    end
    if (rst_n && store.free_push) begin
      freed.push_back(store.free_entry);
    end
  end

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

  // ==========================================================================
  // Expected events, written out by hand
  // ==========================================================================

  function automatic int price_of(int instr, int level);
    return BASE[instr] + level;
  endfunction

  function automatic order_id_t id_of(free_entry_t entry);
    return '{transient: 1'b0, lane: LANE_W'(LANE), slot: entry.slot, gen: entry.gen};
  endfunction

  function automatic void expect_aggressor(int instr, bit side, int qty, int leaves, int level);
    event_t e = '0;
    e.kind       = EVT_IMPLIED;
    e.aggressor  = 1'b1;
    e.side       = side;
    e.instrument = INSTR_W'(GLOBAL + instr);
    e.session    = SESSION_W'(AGG_SESSION);
    e.order_id   = AGG_ID;
    e.quantity   = TOTAL_W'(qty);
    e.leaves     = QTY_W'(leaves);
    e.price      = PRICE_W'(price_of(instr, level));
    e.client_id  = CLIENT;
    expected.push_back(e);
  endfunction

  function automatic void expect_source(int instr, bit side, free_entry_t order, int qty,
                                        int leaves, int level);
    event_t e = '0;
    e.kind       = EVT_IMPLIED;
    e.side       = side;
    e.instrument = INSTR_W'(GLOBAL + instr);
    e.session    = SESSION_W'(REST_SESSION);
    e.order_id   = id_of(order);
    e.quantity   = TOTAL_W'(qty);
    e.leaves     = QTY_W'(leaves);
    e.price      = PRICE_W'(price_of(instr, level));
    expected.push_back(e);
  endfunction

  function automatic void expect_level(int instr, bit side, int level, int visible);
    expected.push_back(
        level_event(
        side, INSTR_W'(GLOBAL + instr), PRICE_W'(price_of(instr, level)), TOTAL_W'(visible)));
  endfunction

  function automatic void expect_cancel(int instr, bit side, free_entry_t order, int qty);
    expected.push_back(order_event(
                       EVT_CANCELLED,
                       CXL_STP_RESTING,
                       side,
                       INSTR_W'(GLOBAL + instr),
                       SESSION_W'(REST_SESSION),
                       id_of(
                           order
                       ),
                       QTY_W'(qty),
                       '0
                       ));
  endfunction

  function automatic void expect_fill(int instr, bit side, free_entry_t order, int qty, int leaves,
                                      int level, int contra_leaves);
    event_t e = '0;
    e.kind            = EVT_FILL;
    e.side            = side;
    e.instrument      = INSTR_W'(GLOBAL + instr);
    e.session         = SESSION_W'(AGG_SESSION);
    e.order_id        = AGG_ID;
    e.quantity        = TOTAL_W'(qty);
    e.leaves          = QTY_W'(leaves);
    e.price           = PRICE_W'(price_of(instr, level));
    e.client_id       = CLIENT;
    e.contra_session  = SESSION_W'(REST_SESSION);
    e.contra_order_id = id_of(order);
    e.contra_leaves   = QTY_W'(contra_leaves);
    expected.push_back(e);
  endfunction

  task automatic compare(string name);
    if (observed.size() != expected.size()) begin
      $error("%s: %0d events, %0d expected", name, observed.size(), expected.size());
      errors++;
    end
    for (int i = 0; i < observed.size() || i < expected.size(); i++) begin
      if (i >= observed.size()) begin
        $error("%s: missing event %0d: %s", name, i, show(expected[i]));
        errors++;
      end else if (i >= expected.size()) begin
        $error("%s: extra event %0d: %s", name, i, show(observed[i]));
        errors++;
      end else if (observed[i] !== expected[i]) begin
        $error("%s: event %0d\n  got  %s\n  want %s", name, i, show(observed[i]), show(expected[i]
               ));
        errors++;
      end else begin
        checked++;
      end
    end
  endtask

  task automatic check_value(string what, longint got, longint want);
    if (got != want) begin
      $error("%s is %0d, expected %0d", what, got, want);
      errors++;
    end else begin
      checked++;
    end
  endtask

  // ==========================================================================
  // Book set-up, as the command engine would rest orders
  // ==========================================================================

  // Orders of each book side and level, in time order, for the links
  free_entry_t queue[INSTRS][2][NUM_LEVELS][$];
  longint unsigned total_visible[INSTRS][2][NUM_LEVELS];
  longint unsigned total_hidden[INSTRS][2][NUM_LEVELS];
  record_t records[SLOTS];

  // The testbench drives and samples at the falling edge, so every request
  // is steady at the rising edge that takes it
  task automatic idle_requests();
    tb_read        = 1'b0;
    tb_write       = 1'b0;
    tb_valid_set   = 1'b0;
    tb_alloc       = 1'b0;
    tb_level_read  = 1'b0;
    tb_level_write = 1'b0;
    tb_bit_write   = 1'b0;
    tb_best_write  = 1'b0;
  endtask

  task automatic step();
    @(negedge clk);
    idle_requests();
  endtask

  task automatic reset_dut();
    @(negedge clk);
    rst_n       = 1'b0;
    sweep_owns  = 1'b0;
    sweep.arm   = 1'b0;
    sweep.start = 1'b0;
    idle_requests();
    repeat (4) step();
    rst_n = 1'b1;
    repeat (2) step();
    foreach (queue[i, s, l]) begin
      queue[i][s][l].delete();
      total_visible[i][s][l] = 0;
      total_hidden[i][s][l]  = 0;
    end
    observed.delete();
    observed_cycle.delete();
    freed.delete();
    expected.delete();
  endtask

  function automatic bit better_level(bit side, int a, int b);
    return (side == SIDE_BUY) ? (a > b) : (a < b);
  endfunction

  function automatic int best_level(int instr, bit side);
    int best = -1;
    for (int l = 0; l < NUM_LEVELS; l++) begin
      if (queue[instr][side][l].size() != 0 && (best < 0 || better_level(side, l, best))) begin
        best = l;
      end
    end
    return best;
  endfunction

  task automatic rest(input int instr, input bit side, input int level, input int qty,
                      input int firm, input int display, output free_entry_t order);
    record_t rec = '0;
    int shown;
    int best_before;
    best_before = best_level(instr, side);
    while (!store.alloc_valid) step();
    order = store.alloc_entry;
    tb_alloc = 1'b1;
    step();
    shown = (display != 0 && display < qty) ? display : qty;
    rec.gen = order.gen;
    rec.next = order.slot;
    rec.prev    = (queue[instr][side][level].size() != 0) ? queue[instr][side][level][$].slot :
        order.slot;
    rec.instr = LOCAL_INSTR_W'(instr);
    rec.side = side;
    rec.level = LEVEL_W'(level);
    rec.session = SESSION_W'(REST_SESSION);
    rec.firm = FIRM_W'(firm);
    rec.open = QTY_W'(qty);
    rec.visible = QTY_W'(shown);
    rec.display = QTY_W'(display);
    records[order.slot] = rec;
    tb_write = 1'b1;
    tb_write_slot = order.slot;
    tb_write_mask = SLICE_ALL;
    tb_write_record = rec;
    tb_valid_set = 1'b1;
    tb_valid_slot = order.slot;
    step();
    if (queue[instr][side][level].size() != 0) begin
      record_t link = records[queue[instr][side][level][$].slot];
      link.next                                  = order.slot;
      records[queue[instr][side][level][$].slot] = link;
      tb_write                                   = 1'b1;
      tb_write_slot                              = queue[instr][side][level][$].slot;
      tb_write_mask                              = SLICE_NEXT;
      tb_write_record                            = link;
      step();
    end
    queue[instr][side][level].push_back(order);
    total_visible[instr][side][level] += shown;
    total_hidden[instr][side][level] += qty - shown;
    tb_level_write = 1'b1;
    tb_level_instr = LOCAL_INSTR_W'(instr);
    tb_level_side = side;
    tb_level_index = LEVEL_W'(level);
    tb_level_entry = '{
        queue[instr][side][level][0].slot,
        order.slot,
        TOTAL_W'(total_visible[instr][side][level]),
        TOTAL_W'(total_hidden[instr][side][level])
    };
    tb_bit_write = 1'b1;
    tb_bit_value = 1'b1;
    if (best_before < 0 || better_level(side, level, best_before)) begin
      tb_best_write = 1'b1;
      tb_best_value = '{1'b1, LEVEL_W'(level)};
    end
    step();
    // Let the write queues drain before the next order
    repeat (4) step();
  endtask

  // ==========================================================================
  // Sweep of one aggressor, as the command engine starts it
  // ==========================================================================

  int unsigned result_remaining;
  bit result_stopped;
  longint start_cycle;

  // A late level, when given, is emptied and its side's best price moved in
  // the cycle before the start, as the trailing stage of the command before
  // would do it
  task automatic run_sweep(input int instr, input bit side, input int limit, input int qty,
                           input int stp = STP_NONE, input bit fok = 0, input int late_instr = -1,
                           input bit late_side = 0, input int late_level = 0,
                           input int late_best = 0);
    int first;
    bit real_cross;
    int watch = 0;
    first             = best_level(instr, !side);
    real_cross        = (first >= 0) && ((side == SIDE_BUY) ? (first <= limit) : (first >= limit));
    sweep.fok         = fok;
    sweep.real_cross  = real_cross;
    sweep.instr       = LOCAL_INSTR_W'(instr);
    sweep.side        = side;
    sweep.limit       = LEVEL_W'(limit);
    sweep.first_level = LEVEL_W'((first < 0) ? 0 : first);
    sweep.quantity    = QTY_W'(qty);
    sweep.stp         = 2'(stp);
    sweep.firm        = FIRM_W'(AGG_FIRM);
    sweep.session     = SESSION_W'(AGG_SESSION);
    sweep.order_id    = AGG_ID;
    sweep.client_id   = CLIENT;
    sweep.instrument  = INSTR_W'(GLOBAL + instr);
    sweep.base        = PRICE_W'(BASE[instr]);
    observed.delete();
    observed_cycle.delete();
    freed.delete();
    expected.delete();
    step();
    // Decision cycle of the add: start window, then the start with the read
    // of the first level
    sweep.arm = 1'b1;
    if (late_instr >= 0) begin
      tb_level_instr = LOCAL_INSTR_W'(late_instr);
      tb_level_side  = late_side;
      tb_level_index = LEVEL_W'(late_level);
      tb_bit_write   = 1'b1;
      tb_bit_value   = 1'b0;
      tb_best_write  = 1'b1;
      tb_best_value  = '{1'b1, LEVEL_W'(late_best)};
    end
    step();
    while (!go) step();
    sweep.start = 1'b1;
    if (real_cross) begin
      tb_level_read  = 1'b1;
      tb_level_instr = LOCAL_INSTR_W'(instr);
      tb_level_side  = !side;
      tb_level_index = LEVEL_W'(first);
    end
    start_cycle = cycle;
    step();
    sweep_owns  = 1'b1;
    sweep.arm   = 1'b0;
    sweep.start = 1'b0;
    while (!sweep.done) begin
      step();
      if (++watch > WATCHDOG) $fatal(1, "TEST FAILED: sweep does not end");
    end
    result_remaining = sweep.remaining;
    result_stopped   = sweep.stopped;
    step();
    sweep_owns = 1'b0;
    repeat (4) step();
  endtask

  task automatic read_level(input int instr, input bit side, input int level, output level_t entry);
    tb_level_read  = 1'b1;
    tb_level_instr = LOCAL_INSTR_W'(instr);
    tb_level_side  = side;
    tb_level_index = LEVEL_W'(level);
    step();
    entry = ladder.read_entry;
  endtask

  task automatic read_record(input free_entry_t order, output record_t rec);
    tb_read      = 1'b1;
    tb_read_slot = order.slot;
    step();
    rec = store.read_record;
  endtask

  function automatic best_t best_of(int instr, bit side);
    return best_now[instr][side];
  endfunction

  task automatic check_level(string name, int instr, bit side, int level, int visible, int hidden,
                             free_entry_t head, free_entry_t tail);
    level_t entry;
    read_level(instr, side, level, entry);
    check_value({name, " level visible"}, entry.visible, visible);
    check_value({name, " level hidden"}, entry.hidden, hidden);
    check_value({name, " level head"}, entry.head, head.slot);
    check_value({name, " level tail"}, entry.tail, tail.slot);
  endtask

  task automatic check_order(string name, free_entry_t order, int open, int visible);
    record_t rec;
    read_record(order, rec);
    check_value({name, " open"}, rec.open, open);
    check_value({name, " visible"}, rec.visible, visible);
  endtask

  task automatic check_best(string name, int instr, bit side, bit valid, int level);
    best_t best = best_of(instr, side);
    check_value({name, " best valid"}, best.valid, valid);
    if (valid) check_value({name, " best level"}, best.level, level);
  endtask

  task automatic check_freed(string name, free_entry_t orders[$]);
    check_value({name, " frees"}, freed.size(), orders.size());
    foreach (orders[i]) begin
      if (i < freed.size()) begin
        check_value({name, " freed slot"}, freed[i].slot, orders[i].slot);
        check_value({name, " freed generation"}, freed[i].gen, orders[i].gen + 1);
      end
    end
  endtask

  // Cycles from one aggressor event to the next
  function automatic longint aggressor_gap(int first_index, int second_index);
    longint at[$];
    foreach (observed[i]) begin
      if (observed[i].kind == EVT_IMPLIED && observed[i].aggressor) at.push_back(observed_cycle[i]);
    end
    return at[second_index] - at[first_index];
  endfunction

  function automatic longint first_implied();
    foreach (observed[i]) begin
      if (observed[i].kind == EVT_IMPLIED) return observed_cycle[i] - start_cycle;
    end
    return -1;
  endfunction

  `include "tb_sweep_implied_model.svh"
  `include "tb_sweep_implied_tests.svh"

  // ==========================================================================
  // Main
  // ==========================================================================

  initial begin
    void'($value$plusargs("GO=%d", go_percent));
    go_random = 1'b1;
    run_tests();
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
