// ============================================================================
// hsm_tb_tests_figures.svh : top-level measurements of lane figures
// ============================================================================

// ----------------------------------------------------------------------------
// Probe logs
// ----------------------------------------------------------------------------
typedef struct {
  longint      cycle;
  longint      starved;
  logic [47:0] client_id;
  int          op;
  int          lane;
} lane_take_t;

// Commands taken by each lane engine, filled by hsm_tb_lane_probe
class hsm_tb_lane_log;
  static int         probes;
  static lane_take_t takes[$];
  static longint     accepted[MAX_LANES];
  static longint     starved[MAX_LANES];

  static function void enroll(int lane);
    probes++;
  endfunction

  // A cycle in which the engine is ready and no command waits counts as starved
  static function void sample(int lane, longint cycle, bit accept, bit take_valid, bit take_ready,
                              logic [47:0] client_id, int op);
    if (accept) accepted[lane]++;
    if (take_ready && !take_valid) starved[lane]++;
    if (take_ready && take_valid) begin
      lane_take_t take;
      take.cycle     = cycle;
      take.starved   = starved[lane];
      take.client_id = client_id;
      take.op        = op;
      take.lane      = lane;
      takes.push_back(take);
    end
  endfunction
endclass

// Clock edges of every flop cell and accesses of every RAM macro, filled by
// the cell probes of a netlist run
class hsm_tb_activity_log;
  static bit     counting;
  static string  flop_paths[$];
  static longint flop_edges[$];
  static longint edge_total;
  static int     macros;
  static longint macro_accesses;

  static function int enroll_flop(string path);
    flop_paths.push_back(path);
    flop_edges.push_back(0);
    return flop_paths.size() - 1;
  endfunction

  static function void flop_edge(int index);
    if (!counting) return;
    flop_edges[index]++;
    edge_total++;
  endfunction

  static function void enroll_macro();
    macros++;
  endfunction

  static function void macro_access();
    if (counting) macro_accesses++;
  endfunction

  static function void clear();
    foreach (flop_edges[i]) flop_edges[i] = 0;
    edge_total = 0;
    macro_accesses = 0;
  endfunction
endclass

// RAM accesses of one command class, by store. Lane arrays that the
// build keeps in flops are no SRAM and are tallied apart.
typedef struct {
  longint record;
  longint level;
  longint free_queue;
  longint table_copy;
  longint other_lane;
  longint lane_flops;
  longint outside;
} ram_split_t;

class hsm_tb_tests_figures extends hsm_tb_tests_corner;
  localparam int HOT_SETTLE_COMMANDS = 200;
  localparam int HOT_TAIL_COMMANDS = 50;
  localparam int ORDER_CYCLES = 4;
  localparam int FILL_CYCLES = 2;
  localparam int ADD_ACCESSES = 4;
  localparam int CANCEL_ACCESSES = 5;
  localparam int HEARTBEAT_STRIPS = 2;

  string lane_ram = "u_lane.";
  string table_ram = "u_lane.u_ladder.u_table";

  // Accesses of every lane RAM over the SRAM test, counted or not
  longint lane_ram_accesses[string];

  // Idle hold cycles of each checker in the heartbeat window
  int              activity_window;
  longint unsigned hold_in_window[$];

  function new(hsm_tb_env env, bit [63:0] seed);
    super.new(env, seed);
    void'($value$plusargs("LANE_RAM=%s", lane_ram));
    void'($value$plusargs("TABLE_RAM=%s", table_ram));
  endfunction

  // --------------------------------------------------------------------------
  // Helpers
  // --------------------------------------------------------------------------
  function int session_of(int index);
    return (index % PORTS) * 256 + (index / PORTS) % 8;
  endfunction

  // Stream time catches up with the time of day, never going back
  function void catch_up_clock();
    if (traffic.clock_ns < now_ns()) traffic.clock_ns = now_ns();
  endfunction

  function int rejects();
    int total = 0;
    foreach (env.book.reject_count[r]) total += env.book.reject_count[r];
    return total;
  endfunction

  // Send every pending message at once, so that the ports stay backlogged
  function void backlog_ports();
    for (int p = 0; p < PORTS; p++) foreach (env.ports[p].pending[i]) env.ports[p].pending[i].arrival = 0;
  endfunction

  // Wait until the lane has taken nothing for a while
  task wait_lane_quiet(int quiet_cycles = 200);
    int seen = -1;
    int quiet = 0;
    while (quiet < quiet_cycles) begin
      env.wait_cycles(10);
      if (hsm_tb_lane_log::takes.size() == seen) quiet += 10;
      else quiet = 0;
      seen = hsm_tb_lane_log::takes.size();
    end
  endtask

  function ram_split_t ram_split();
    ram_split_t split = '{default: 0};
    foreach (hsm_ram_stats_pkg::reads[path]) add_split(split, path, hsm_ram_stats_pkg::reads[path]);
    foreach (hsm_ram_stats_pkg::writes[path]) add_split(split, path, hsm_ram_stats_pkg::writes[path]);
    return split;
  endfunction

  function void add_split(ref ram_split_t split, input string path, input longint count);
    if (hsm_ram_stats_pkg::contains(path, lane_ram))
      lane_ram_accesses[path] = lane_ram_accesses.exists(path) ? lane_ram_accesses[path] + count : count;
    if (!hsm_ram_stats_pkg::contains(path, lane_ram)) split.outside += count;
    else if (!hsm_ram_stats_pkg::is_macro(path)) split.lane_flops += count;
    else if (hsm_ram_stats_pkg::contains(path, record_ram)) split.record += count;
    else if (hsm_ram_stats_pkg::contains(path, level_ram)) split.level += count;
    else if (hsm_ram_stats_pkg::contains(path, free_ram)) split.free_queue += count;
    else if (hsm_ram_stats_pkg::contains(path, table_ram)) split.table_copy += count;
    else split.other_lane += count;
  endfunction

  function longint lane_total(ram_split_t split);
    return split.record + split.level + split.free_queue + split.table_copy + split.other_lane;
  endfunction

  // ==========================================================================
  // Hot instrument
  // ==========================================================================
  // Price level that rests or crosses, from the shadow book
  function int hot_level(int instrument, bit side, bit crossing);
    int saved = traffic.cross_percent;
    int level;
    traffic.cross_percent = crossing ? 100 : 0;
    level = traffic.random_level(instrument, side);
    traffic.cross_percent = saved;
    return level;
  endfunction

  function void hot_add(int instrument, int index, bit crossing);
    bit side = traffic.random.chance(50);
    int level = hot_level(instrument, side, crossing);
    int session = session_of(index);
    traffic.send(traffic.add(session, instrument, side, traffic.base(instrument) + level, traffic.random.range(1, 100)),
                 session / 256);
  endfunction

  function bit hot_cancel(int instrument);
    hsm_tb_order live[$];
    hsm_tb_order order;
    foreach (traffic.shadow_book.orders[i])
      if (traffic.shadow_book.orders[i].resting && traffic.shadow_book.orders[i].instrument == instrument)
        live.push_back(traffic.shadow_book.orders[i]);
    if (live.size() == 0) return 0;
    order = live[traffic.random.below(live.size())];
    traffic.send(traffic.cancel(order.session, order.id, order.instrument), order.session / 256);
    return 1;
  endfunction

  // One backlogged phase, returning the index of its first take
  task hot_phase(int instrument, int messages, int cross_percent, int cancel_percent, output int first_take);
    catch_up_clock();
    for (int i = 0; i < messages; i++) begin
      int roll = traffic.random.below(100);
      if (roll < cancel_percent && hot_cancel(instrument)) continue;
      hot_add(instrument, i, roll >= 100 - cross_percent);
    end
    first_take = hsm_tb_lane_log::takes.size();
    backlog_ports();
    wait_sent();
    wait_lane_quiet();
  endtask

  // Rate and fill bound over the settled part of one phase
  function void hot_judge(string label, int first, int last, ref int fills_of[logic [47:0]], input bit rate_target);
    int start = first + HOT_SETTLE_COMMANDS;
    int stop = last - HOT_TAIL_COMMANDS;
    longint cycles, starved, allowed, fills, commands;
    longint over_count = 0, over_worst = 0;
    longint class_count[6], class_cycles[6], class_worst[6];
    real rate;
    if (stop - start < 500) begin
      expect_true(0, $sformatf("%s: %0d commands in the window, 500 needed", label, stop - start));
      return;
    end
    commands = stop - start;
    cycles = hsm_tb_lane_log::takes[stop].cycle - hsm_tb_lane_log::takes[start].cycle;
    starved = hsm_tb_lane_log::takes[stop].starved - hsm_tb_lane_log::takes[start].starved;
    allowed = 0;
    fills = 0;
    for (int i = start; i < stop; i++) begin
      lane_take_t take = hsm_tb_lane_log::takes[i];
      longint cost = hsm_tb_lane_log::takes[i + 1].cycle - take.cycle -
                     (hsm_tb_lane_log::takes[i + 1].starved - take.starved);
      int own_fills;
      if (!fills_of.exists(take.client_id)) begin
        expect_true(0, $sformatf("%s: lane command with client ID %0h has no released message", label, take.client_id));
        return;
      end
      own_fills = fills_of[take.client_id];
      fills += own_fills;
      begin
        int group = take.op == 1 ? 5 : (own_fills < 4 ? own_fills : 4);
        class_count[group]++;
        class_cycles[group] += cost;
        if (cost > class_worst[group]) class_worst[group] = cost;
      end
      allowed += ORDER_CYCLES + FILL_CYCLES * own_fills;
      if (cost > ORDER_CYCLES + FILL_CYCLES * own_fills) begin
        over_count++;
        if (cost - ORDER_CYCLES - FILL_CYCLES * own_fills > over_worst)
          over_worst = cost - ORDER_CYCLES - FILL_CYCLES * own_fills;
      end
    end
    rate = real'(commands) / real'(cycles);
    $display("hot_instrument: %s: %0d commands, %0d fills over %0d cycles, %0d of them starved: %0.4f commands a cycle, %0.1f M/s at 600 MHz",
             label, commands, fills, cycles, starved, rate, rate * 600.0);
    $display("hot_instrument: %s: lane busy %0d cycles, bound 4 a command plus 2 a fill %0d cycles (%0.3f of the bound), %0d commands over their own bound by up to %0d cycles",
             label, cycles - starved, allowed, real'(cycles - starved) / real'(allowed), over_count, over_worst);
    for (int group = 0; group < 6; group++)
      if (class_count[group] > 0)
        $display("hot_instrument: %s: %s, %0d commands, %0.2f cycles mean, %0d worst, own bound %0s",
                 label, group == 5 ? "cancels" : $sformatf("adds, %0d%0s fills", group, group == 4 ? "+" : ""),
                 class_count[group], real'(class_cycles[group]) / class_count[group], class_worst[group],
                 group == 5 ? "4" : $sformatf("%0d", ORDER_CYCLES + FILL_CYCLES * group));
    expect_true(cycles - starved <= allowed,
                $sformatf("%s: lane cycles %0d within 4 a command and 2 a fill (%0d)", label, cycles - starved, allowed));
    if (rate_target)
      expect_true(commands * ORDER_CYCLES >= cycles,
                  $sformatf("%s: %0.1f M/s reaches 150 M/s", label, rate * 600.0));
  endfunction

  task hot_instrument();
    int instrument = 0;
    int adds = 2400;
    int cancels = 1600;
    int mixed = 2400;
    int first[4];
    int fills_of[logic [47:0]];
    int lane_of[logic [47:0]];
    int crossing = 0;
    logic [63:0] router_stall, journal_stall;
    void'($value$plusargs("MESSAGES=%d", mixed));
    expect_true(hsm_tb_lane_log::probes > 0, "lane probes bound (file list dv/tests/hsm_tb_figures.f)");
    if (hsm_tb_lane_log::probes == 0) return;
    begin_test(60);
    env.report_monitor.ready_percent = 100;
    env.md_monitor.ready_percent = 100;
    traffic.gap_max_ns = 1;
    hot_phase(instrument, adds, 0, 0, first[0]);
    hot_phase(instrument, cancels, 0, 100, first[1]);
    hot_phase(instrument, mixed, 20, 20, first[2]);
    first[3] = hsm_tb_lane_log::takes.size();
    finish_check("hot_instrument", 400);
    expect_true(rejects() == 0, $sformatf("every command accepted (%0d rejects)", rejects()));
    env.apb.read64(REG_CNT_STALL_ROUTER, router_stall);
    env.apb.read64(REG_CNT_STALL_JOURNAL, journal_stall);

    // Fills of each message from the model, by client ID
    foreach (env.released[n]) begin
      msg_t msg = env.sequencer.queued[env.released[n]].msg;
      fills_of[msg.client_id] = 0;
    end
    foreach (env.book.reports[i]) begin
      report_t report = env.book.reports[i];
      if (report.kind == RPT_FILL && report.aggressor) begin
        int position = int'(longint'(report.global_seq) - env.config_.seq_base);
        int queued_index = env.released[position];
        queued_t item = env.sequencer.queued[queued_index];
        fills_of[item.msg.client_id]++;
      end
    end
    foreach (fills_of[client]) if (fills_of[client] > 0) crossing++;
    foreach (hsm_tb_lane_log::takes[i]) lane_of[hsm_tb_lane_log::takes[i].client_id]++;
    expect_true(lane_of.size() == fills_of.size() && hsm_tb_lane_log::takes.size() == fills_of.size(),
                $sformatf("one lane command for each of %0d released messages (%0d commands)", fills_of.size(),
                          hsm_tb_lane_log::takes.size()));
    $display("hot_instrument: %0d messages on instrument %0d, %0d of them crossing, sequencer held %0d cycles by the router and %0d by the journal",
             fills_of.size(), instrument, crossing, router_stall, journal_stall);

    hot_judge("non-crossing adds", first[0], first[1] - 1, fills_of, 1);
    hot_judge("cancels", first[1], first[2] - 1, fills_of, 1);
    hot_judge("mix with 20% crossing", first[2], first[3] - 1, fills_of, 0);
  endtask

  // ==========================================================================
  // SRAM accesses per command
  // ==========================================================================
  function void print_split(string label, ram_split_t split, int commands);
    $display("sram_accesses: %s: %0.2f lane SRAM accesses a command (record %0.2f, level %0.2f, free queue %0.2f, table copy %0.2f, other lane %0.2f), book %0.2f, lane flop arrays %0.2f not counted, outside the lane %0.2f, over %0d",
             label, real'(lane_total(split)) / commands, real'(split.record) / commands,
             real'(split.level) / commands, real'(split.free_queue) / commands, real'(split.table_copy) / commands,
             real'(split.other_lane) / commands, real'(split.record + split.level) / commands,
             real'(split.lane_flops) / commands, real'(split.outside) / commands, commands);
  endfunction

  // Backlogged stream: mean accesses a command
  task stream_cost(string label, int target, ref msg_t messages[$], ref int ports[$], output real mean);
    ram_split_t split;
    env.wait_cycles(300);
    hsm_ram_stats_pkg::clear();
    catch_up_clock();
    foreach (messages[i]) traffic.send(messages[i], ports[i]);
    backlog_ports();
    wait_sent();
    wait_lane_quiet();
    env.wait_cycles(100);
    split = ram_split();
    print_split(label, split, messages.size());
    mean = real'(lane_total(split)) / messages.size();
    expect_true(lane_total(split) > 0, {label, ": lane RAM accesses counted"});
    expect_true(lane_total(split) <= longint'(target) * messages.size(),
                $sformatf("%s: %0.2f lane SRAM accesses a command within %0d", label, mean, target));
  endtask

  // Each command alone: worst single command
  task single_cost(string label, int target, ref msg_t messages[$], ref int ports[$], output longint worst);
    ram_split_t split, worst_split;
    worst = -1;
    foreach (messages[i]) begin
      env.wait_cycles(60);
      hsm_ram_stats_pkg::clear();
      catch_up_clock();
      traffic.send(messages[i], ports[i], 0);
      wait_sent();
      env.wait_cycles(120);
      split = ram_split();
      if (lane_total(split) > worst) begin
        worst = lane_total(split);
        worst_split = split;
      end
    end
    $display("sram_accesses: %s: worst single command %0d lane SRAM accesses (record %0d, level %0d, free queue %0d, table copy %0d, other lane %0d, lane flop arrays %0d not counted), over %0d commands",
             label, worst, worst_split.record, worst_split.level, worst_split.free_queue, worst_split.table_copy,
             worst_split.other_lane, worst_split.lane_flops, messages.size());
    expect_true(worst > 0, {label, ": lane RAM accesses counted"});
    expect_true(worst <= target, $sformatf("%s: worst single command %0d lane SRAM accesses within %0d", label, worst, target));
  endtask

  // Adds on instruments from first_instrument, each to a free level or to
  // one of eight seeded levels
  function void build_adds(int first_instrument, int count, bit occupied, ref msg_t messages[$], ref int ports[$]);
    for (int i = 0; i < count; i++) begin
      int instrument, level, session;
      bit side;
      if (occupied) begin
        instrument = first_instrument;
        side = i % 2;
        level = side ? 150 + i % 8 : 100 - i % 8;
      end else begin
        instrument = first_instrument + i / 200;
        side = i % 2;
        level = side ? 140 + (i % 200) / 2 : 115 - (i % 200) / 2;
      end
      session = session_of(i);
      messages.push_back(traffic.add(session, instrument, side, traffic.base(instrument) + level, 5));
      ports.push_back(session / 256);
    end
  endfunction

  // Cancels of resting orders of the shadow book, newest first, oldest
  // first, or oldest first among orders with a neighbour on both sides.
  // Middle orders are taken from the front, so that the newest-first
  // cancels of the same batch leave them in the middle.
  typedef enum int {
    PICK_NEWEST,
    PICK_OLDEST,
    PICK_MIDDLE
  } pick_e;

  function bit in_middle(hsm_tb_order order);
    int key = traffic.shadow_book.book_key(order.instrument, order.side, order.level);
    int size = traffic.shadow_book.book[key].size();
    return size > 2 && traffic.shadow_book.book[key][0] != order && traffic.shadow_book.book[key][size - 1] != order;
  endfunction

  function void build_cancels(int first_instrument, int last_instrument, int count, pick_e pick,
                              ref msg_t messages[$], ref int ports[$]);
    int total = traffic.shadow_book.orders.size();
    int wanted = messages.size() + count;
    bit taken[logic [25:0]];
    foreach (messages[i]) if (messages[i].kind == MSG_CANCEL) taken[messages[i].order_id[25:0]] = 1;
    for (int k = 0; k < total && messages.size() < wanted; k++) begin
      hsm_tb_order order = traffic.shadow_book.orders[pick == PICK_NEWEST ? total - 1 - k : k];
      if (!order.resting || order.instrument < first_instrument || order.instrument > last_instrument) continue;
      if (taken.exists(order.id) || (pick == PICK_MIDDLE && !in_middle(order))) continue;
      taken[order.id] = 1;
      messages.push_back(traffic.cancel(order.session, order.id, order.instrument));
      ports.push_back(order.session / 256);
    end
  endfunction

  function int resting_orders();
    int count = 0;
    foreach (traffic.shadow_book.orders[i]) count += traffic.shadow_book.orders[i].resting;
    return count;
  endfunction

  // Adds are built against the shadow book only once they are sent, so each
  // batch is sent before the next is built
  task measure_store(string state, ref real means[4], ref longint worst[4]);
    msg_t messages[$];
    int ports[$];

    // Seeded levels for the occupied-level stream
    build_adds(10, 16, 1, messages, ports);
    foreach (messages[i]) traffic.send(messages[i], ports[i]);
    messages.delete();
    ports.delete();

    build_adds(10, 256, 1, messages, ports);
    stream_cost({state, ", add to an occupied level"}, ADD_ACCESSES, messages, ports, means[0]);
    messages.delete();
    ports.delete();
    build_cancels(10, 10, 120, PICK_NEWEST, messages, ports);
    build_cancels(10, 10, 120, PICK_MIDDLE, messages, ports);
    stream_cost({state, ", cancel at an occupied level"}, CANCEL_ACCESSES, messages, ports, means[1]);
    messages.delete();
    ports.delete();

    build_adds(20, 400, 0, messages, ports);
    stream_cost({state, ", add to an empty level"}, ADD_ACCESSES, messages, ports, means[2]);
    messages.delete();
    ports.delete();
    build_cancels(20, 21, 400, PICK_OLDEST, messages, ports);
    stream_cost({state, ", cancel of an order alone at its level"}, CANCEL_ACCESSES, messages, ports, means[3]);
    messages.delete();
    ports.delete();

    // Single commands: adds to empty and occupied levels, then cancels of
    // heads, middles, tails and lone orders
    build_adds(30, 24, 0, messages, ports);
    build_adds(10, 24, 1, messages, ports);
    single_cost({state, ", single adds"}, ADD_ACCESSES, messages, ports, worst[0]);
    messages.delete();
    ports.delete();
    build_cancels(10, 10, 12, PICK_NEWEST, messages, ports);
    build_cancels(10, 10, 12, PICK_MIDDLE, messages, ports);
    build_cancels(30, 30, 24, PICK_NEWEST, messages, ports);
    build_cancels(10, 10, 12, PICK_OLDEST, messages, ports);
    single_cost({state, ", single cancels"}, CANCEL_ACCESSES, messages, ports, worst[1]);
  endtask

  // Every lane RAM that the test saw or that gave its mapping, and whether
  // its accesses count as SRAM
  function void print_lane_rams();
    int counted = 0;
    foreach (hsm_ram_stats_pkg::in_flops[path])
      if (hsm_ram_stats_pkg::contains(path, lane_ram) && !lane_ram_accesses.exists(path))
        lane_ram_accesses[path] = 0;
    foreach (lane_ram_accesses[path]) begin
      bit macro = hsm_ram_stats_pkg::is_macro(path);
      counted += macro;
      $display("sram_accesses: lane RAM %s, %s, %0s, %0d accesses in the test", path, hsm_ram_stats_pkg::kind(path),
               macro ? "counted" : "not counted", lane_ram_accesses[path]);
    end
    expect_true(counted > 0, $sformatf("lane SRAMs counted (%0d)", counted));
  endfunction

  task sram_accesses();
    real fresh_means[4], reused_means[4];
    longint fresh_worst[4], reused_worst[4];
    msg_t messages[$];
    int ports[$];
    int slots = env.config_.lane_slots;
    int fill;
    begin_test(0);
    traffic.gap_max_ns = 1;

    // Slots from the never-used counter
    measure_store("fresh store", fresh_means, fresh_worst);
    wait_sent();
    env.wait_cycles(300);

    // Every slot used once, then freed: slots now come from the free queue
    fill = slots - resting_orders();
    for (int i = 0; i < fill; i++) begin
      int session = session_of(i);
      int instrument = 40 + i / 400;
      traffic.send(traffic.add(session, instrument, i % 2, traffic.base(instrument) + (i % 2 ? 150 : 100) + i % 3, 1),
                   session / 256);
      if (i % 512 == 511) begin
        backlog_ports();
        wait_sent();
      end
    end
    backlog_ports();
    wait_sent();
    build_cancels(0, 63, slots, PICK_NEWEST, messages, ports);
    catch_up_clock();
    foreach (messages[i]) begin
      traffic.send(messages[i], ports[i]);
      if (i % 512 == 511) begin
        backlog_ports();
        wait_sent();
      end
    end
    backlog_ports();
    wait_sent();
    wait_lane_quiet();
    measure_store("reused store", reused_means, reused_worst);
    wait_sent();
    finish_check("sram_accesses", 400);
    expect_true(rejects() == 0, $sformatf("every command accepted (%0d rejects)", rejects()));
    print_lane_rams();
    $display("sram_accesses: summary: add mean %0.2f occupied, %0.2f empty, worst %0d (target %0d); cancel mean %0.2f occupied, %0.2f alone, worst %0d (target %0d), fresh store",
             fresh_means[0], fresh_means[2], fresh_worst[0], ADD_ACCESSES, fresh_means[1], fresh_means[3],
             fresh_worst[1], CANCEL_ACCESSES);
    $display("sram_accesses: summary: add mean %0.2f occupied, %0.2f empty, worst %0d (target %0d); cancel mean %0.2f occupied, %0.2f alone, worst %0d (target %0d), reused store",
             reused_means[0], reused_means[2], reused_worst[0], ADD_ACCESSES, reused_means[1], reused_means[3],
             reused_worst[1], CANCEL_ACCESSES);
  endtask

  // ==========================================================================
  // Activity with heartbeats only
  // ==========================================================================
  // Heartbeats on every port, one per port every period cycles, staggered
  function void heartbeat_stream(int cycles, int period);
    longint start = now_ns() + 200;
    for (int k = 0; k < cycles * PORTS / period; k++) begin
      int port = k % PORTS;
      msg_t msg = traffic.heartbeat(port * 256);
      msg.timestamp = 64'(start + (longint'(k) * period * 5) / (3 * PORTS));
      traffic.send(msg, port, 0, 1);
    end
  endfunction

  // The first two strips of the spread table, legs and spreads OPEN, with a
  // bid at level 100 and an ask at level 140 on every leg. Each spread then
  // has an implied bid and ask.
  task heartbeat_strips(output int messages);
    env.strip_tables(1, PHASE_CLOSED);
    for (int i = 8 * HEARTBEAT_STRIPS; i < INSTRUMENTS; i++) env.config_.instr_configured[i] = 0;
    begin_test(60, 1, 8 * HEARTBEAT_STRIPS, 0);
    traffic.gap_max_ns = 20;

    // One phase change an instrument, because a change of every instrument
    // walks the whole table
    messages = 0;
    for (int s = 0; s < HEARTBEAT_STRIPS; s++)
      for (int k = 0; k < 7; k++) begin
        traffic.send(traffic.control(0, ACTION_PHASE, 8 * s + k, 0, PHASE_OPEN), 0);
        messages++;
      end

    // Leg orders
    for (int s = 0; s < HEARTBEAT_STRIPS; s++)
      for (int k = 0; k < 4; k++) begin
        int leg = 8 * s + k;
        int port = messages % PORTS;
        traffic.send(traffic.add(port * 256, leg, 0, traffic.base(leg) + 100, 10 + k), port);
        traffic.send(traffic.add(port * 256, leg, 1, traffic.base(leg) + 140, 20 + k), port);
        messages += 2;
      end
  endtask

  // Wait for a report per message, then until no output beat or journal
  // burst has moved for quiet cycles. A phase barrier can keep the outputs
  // silent for longer than that, so the reports are counted first.
  task wait_outputs_quiet(int messages, int quiet_cycles, longint limit = 100_000);
    longint start = env.sys.monitor_cb.cycle;
    int quiet = 0;
    int reports = -1, updates = -1, bursts = -1;
    while (env.report_monitor.beats.size() < messages && env.sys.monitor_cb.cycle - start < limit)
      @(env.sys.monitor_cb);
    expect_true(env.report_monitor.beats.size() >= messages,
                $sformatf("a report for each set-up message (%0d of %0d)", env.report_monitor.beats.size(), messages));
    while (quiet < quiet_cycles) begin
      @(env.sys.monitor_cb);
      if (env.report_monitor.beats.size() != reports || env.md_monitor.beats.size() != updates ||
          env.dram.bursts_seen != bursts || env.dram.outstanding != 0) begin
        quiet = 0;
        reports = env.report_monitor.beats.size();
        updates = env.md_monitor.beats.size();
        bursts = env.dram.bursts_seen;
      end else begin
        quiet++;
      end
    end
  endtask

  // Last implied top at the market-data port of every spread side, against
  // the leg orders: F bid - K ask and F ask - K bid, each with the smaller
  // source quantity
  function void expect_strip_tops();
    implied_top_t last[int];
    foreach (env.md_monitor.beats[i]) begin
      md_implied_t beat = md_implied_t'(env.md_monitor.beats[i]);
      if (int'(beat.kind) != MD_IMPLIED) continue;
      last[2 * int'(beat.pair.first.instrument) + int'(beat.pair.first.side)] = beat.pair.first;
      if (beat.pair.two) last[2 * int'(beat.pair.second.instrument) + int'(beat.pair.second.side)] = beat.pair.second;
    end
    for (int s = 0; s < HEARTBEAT_STRIPS; s++)
      for (int k = 0; k < 3; k++) begin
        int spread = 8 * s + 4 + k;
        int front = 8 * s + k;
        int back = front + 1;
        for (int side = 0; side < 2; side++) begin
          int level = side == 0 ? traffic.base(front) + 100 - traffic.base(back) - 140 - traffic.base(spread) :
                                  traffic.base(front) + 140 - traffic.base(back) - 100 - traffic.base(spread);
          int quantity = side == 0 ? 10 + k : 11 + k;
          bit seen = last.exists(2 * spread + side);
          implied_top_t top = seen ? last[2 * spread + side] : '0;
          expect_true(seen && top.exists && int'(top.level) == level && int'(top.quantity) == quantity,
                      $sformatf("implied %s of spread %0d: %s, expected level %0d quantity %0d",
                                side ? "ask" : "bid", spread, seen ? top_text(top) : "none", level, quantity));
        end
      end
  endfunction

  task activity_heartbeats();
    int cycles = 2000;
    int period = 64;
    bit flops_required = $test$plusargs("FLOP_ACTIVITY");
    longint ram_total, peak = 0, previous, window_start;
    longint always_active = 0;
    int setup_messages, reports_before, updates_before, bursts_before;
    real mean;
    int report;
    string always_list = "activity_always.txt";
    void'($value$plusargs("ACTIVITY_CYCLES=%d", cycles));
    void'($value$plusargs("ACTIVITY_LIST=%s", always_list));
    void'($value$plusargs("HEARTBEAT_PERIOD=%d", period));
    activity_window = cycles;

    // Spreads and resting orders, settled before the heartbeats. One session
    // a port keeps the set-up short in a netlist run.
    heartbeat_strips(setup_messages);
    wait_sent();
    wait_outputs_quiet(setup_messages, 100);
    $display("activity_heartbeats: %0d strips, %0d set-up messages, settled at cycle %0d", HEARTBEAT_STRIPS,
             setup_messages, env.sys.monitor_cb.cycle);

    // Settle on heartbeats
    heartbeat_stream(cycles + 1000, period);
    env.wait_cycles(600);

    // The window opens and closes at falling edges, so it holds exactly
    // cycles rising edges
    @(negedge env.sys.clk);
    hsm_ram_stats_pkg::clear();
    hsm_hold_stats_pkg::clear();
    hsm_tb_activity_log::clear();
    hsm_tb_activity_log::counting = 1;
    reports_before = env.report_monitor.beats.size();
    updates_before = env.md_monitor.beats.size();
    bursts_before = env.dram.bursts_seen;
    window_start = env.sys.monitor_cb.cycle;
    $display("activity_heartbeats: counting from cycle %0d", window_start);
    previous = 0;
    repeat (cycles) begin
      @(negedge env.sys.clk);
      if (hsm_tb_activity_log::edge_total - previous > peak) peak = hsm_tb_activity_log::edge_total - previous;
      previous = hsm_tb_activity_log::edge_total;
    end
    hsm_tb_activity_log::counting = 0;
    hold_in_window = hsm_hold_stats_pkg::cycles;
    ram_total = hsm_ram_stats_pkg::total("");
    $display("activity_heartbeats: %0d cycles from cycle %0d, one heartbeat per port every %0d cycles, %0d port handshakes",
             cycles, window_start, period, traffic.messages_sent);

    // RAM part: wrapper counts in an RTL run, macro enables in a netlist run
    $display("activity_heartbeats: RAM accesses %0d in the RAM wrappers, %0d in %0d macro cells", ram_total,
             hsm_tb_activity_log::macro_accesses, hsm_tb_activity_log::macros);
    expect_true(ram_total == 0, $sformatf("heartbeats enable no RAM wrapper (%0d accesses)", ram_total));
    expect_true(hsm_tb_activity_log::macro_accesses == 0,
                $sformatf("heartbeats enable no RAM macro (%0d accesses)", hsm_tb_activity_log::macro_accesses));

    // Flop part: clock edges of every flop cell of the netlist
    if (!flops_required) begin
      $display("activity_heartbeats: flop enables not counted in this run, they need the netlist run");
    end else if (hsm_tb_activity_log::flop_paths.size() == 0) begin
      expect_true(0, "flop cells probed (netlist with cell probes)");
    end else begin
      expect_true(hsm_tb_activity_log::macros > 0, "RAM macro cells probed");
      mean = real'(hsm_tb_activity_log::edge_total) / (real'(cycles) * hsm_tb_activity_log::flop_paths.size());
      report = $fopen(always_list, "w");
      $fdisplay(report, "# probed %0d flops over %0d cycles", hsm_tb_activity_log::flop_paths.size(), cycles);
      foreach (hsm_tb_activity_log::flop_edges[i])
        if (hsm_tb_activity_log::flop_edges[i] >= cycles) begin
          always_active++;
          $fdisplay(report, "%s", hsm_tb_activity_log::flop_paths[i]);
        end
      $fclose(report);
      $display("activity_heartbeats: %0d flops, %0.2f%% clocked a cycle on average, %0.2f%% at most, %0d clocked in every cycle (target under 5%%)",
               hsm_tb_activity_log::flop_paths.size(), 100.0 * mean,
               100.0 * peak / hsm_tb_activity_log::flop_paths.size(), always_active);
      expect_true(mean < 0.05, $sformatf("%0.2f%% of flop enables active, under 5%%", 100.0 * mean));
    end

    // Heartbeats are never sequenced, so nothing leaves after the set-up
    wait_sent();
    env.wait_cycles(200);
    failures += env.check_all();
    env.summary("activity_heartbeats");
    expect_true(env.released.size() == setup_messages, $sformatf("set-up messages released (%0d of %0d)",
                                                                 env.released.size(), setup_messages));
    expect_true(env.report_monitor.beats.size() == reports_before && env.md_monitor.beats.size() == updates_before &&
                env.dram.bursts_seen == bursts_before,
                "heartbeats only: no output beat or journal burst in the window");
    expect_strip_tops();
  endtask

  // --------------------------------------------------------------------------
  // Dispatch
  // --------------------------------------------------------------------------
  virtual task run(string name);
    case (name)
      "hot_instrument":      hot_instrument();
      "sram_accesses":       sram_accesses();
      "activity_heartbeats": activity_heartbeats();
      default:               super.run(name);
    endcase
  endtask
endclass
