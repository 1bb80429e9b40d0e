// ============================================================================
// hsm_tb_tests_implied_figures.svh : figures of the spread mix
// ============================================================================

class hsm_tb_tests_implied_figures extends hsm_tb_tests_implied;
  localparam int QUIET_ADD_CYCLES    = 4;
  localparam int IMPLIED_FILL_CYCLES = 4;
  localparam int ACK_CYCLES          = 24;
  localparam int FIRST_FILL_CYCLES   = 32;
  localparam int HOT_MD_BEATS        = 3;
  localparam int HOT_TOPS            = 4;
  localparam int NEW_BEST_READS      = 1;
  localparam int NEW_BEST_ROUNDS     = 3;
  localparam int NEW_BEST_RUN        = 120;

  localparam int DEEP_ORDERS     = 4;
  localparam int DEEP_QUANTITY   = 2000;
  localparam int FILL_ORDERS     = 64;
  localparam int FILL_TRIALS     = 8;
  localparam int SETTLE_COMMANDS = 50;
  localparam int TAIL_COMMANDS   = 20;
  localparam int SINGLE_COMMANDS = 8;

  localparam int OP_ADD    = 0;
  localparam int OP_CANCEL = 1;

  // Outright B with the spreads A-B and B-C
  typedef struct {
    int leg_a;
    int leg_b;
    int leg_c;
    int spread_ab;
    int spread_bc;
  } strip_t;

  // Outputs of one released message, seen at the ports and from the model
  typedef struct {
    int md_beats;
    int top_beats;
    int tops;
    int model_tops;
    int model_md_beats;
    int report_beats;
    int fills;
    int implied_fills;
  } message_outputs_t;

  int fair[int];
  int order_count;
  int position_of[logic [47:0]];
  message_outputs_t outputs[int];

  function new(hsm_tb_env env, bit [63:0] seed);
    super.new(env, seed);
  endfunction

  // ==========================================================================
  // Strip table
  // ==========================================================================
  // Every instrument starts in PREOPEN, so one walk opens them all and
  // activates the relations
  task start_strips(int window);
    env.strip_tables();
    begin_test(window, 8, 64, 0);
    env.report_monitor.ready_percent = 100;
    env.md_monitor.ready_percent = 100;
    traffic.gap_max_ns = 1;
    catch_up_clock();
    open_strip();
    wait_sent();
    env.drain();
  endtask

  // The first outright of a lane in two spreads whose five instruments are
  // not used yet
  function bit find_strip(int lane, ref bit used[int], output strip_t strip);
    for (int leg = 0; leg < INSTRUMENTS; leg++) begin
      int spreads[$];
      int ahead = -1;
      int behind = -1;
      if (!env.config_.instr_configured[leg] || env.config_.is_spread(leg) || env.config_.instr_lane[leg] != lane)
        continue;
      env.config_.spreads_of(leg, spreads);
      foreach (spreads[s]) begin
        if (env.config_.instr_back[spreads[s]] == leg) ahead = spreads[s];
        if (env.config_.instr_front[spreads[s]] == leg) behind = spreads[s];
      end
      if (ahead < 0 || behind < 0) continue;
      strip.leg_a     = env.config_.instr_front[ahead];
      strip.leg_b     = leg;
      strip.leg_c     = env.config_.instr_back[behind];
      strip.spread_ab = ahead;
      strip.spread_bc = behind;
      if (used.exists(strip.leg_a) || used.exists(strip.leg_b) || used.exists(strip.leg_c) ||
          used.exists(strip.spread_ab) || used.exists(strip.spread_bc))
        continue;
      used[strip.leg_a] = 1;
      used[strip.leg_b] = 1;
      used[strip.leg_c] = 1;
      used[strip.spread_ab] = 1;
      used[strip.spread_bc] = 1;
      return 1;
    end
    expect_true(0, $sformatf("lane %0d holds a free outright in two spreads", lane));
    return 0;
  endfunction

  function int find_plain(int lane, ref bit used[int]);
    for (int i = 0; i < INSTRUMENTS; i++)
      if (env.config_.instr_configured[i] && !env.config_.holds_relation(i) && env.config_.instr_lane[i] == lane &&
          !used.exists(i)) begin
        used[i] = 1;
        return i;
      end
    expect_true(0, $sformatf("lane %0d holds a free outright without spreads", lane));
    return -1;
  endfunction

  function int band_base(int instrument);
    return env.config_.instr_base[instrument];
  endfunction

  function int keep_in_band(int instrument, int price);
    if (price < band_base(instrument) + 40) return band_base(instrument) + 40;
    if (price > band_base(instrument) + 215) return band_base(instrument) + 215;
    return price;
  endfunction

  // B at mid band, each spread at mid band where its leg allows it
  function void strip_prices(strip_t strip);
    int members[5] = '{strip.leg_a, strip.leg_b, strip.leg_c, strip.spread_ab, strip.spread_bc};
    fair[strip.leg_b]     = band_base(strip.leg_b) + 128;
    fair[strip.leg_a]     = keep_in_band(strip.leg_a, fair[strip.leg_b] + band_base(strip.spread_ab) + 128);
    fair[strip.leg_c]     = keep_in_band(strip.leg_c, fair[strip.leg_b] - band_base(strip.spread_bc) - 128);
    fair[strip.spread_ab] = fair[strip.leg_a] - fair[strip.leg_b];
    fair[strip.spread_bc] = fair[strip.leg_b] - fair[strip.leg_c];
    foreach (members[m]) begin
      int level = fair[members[m]] - band_base(members[m]);
      expect_true(level >= 40 && level <= 215,
                  $sformatf("strip price of instrument %0d at level %0d, inside 40 to 215", members[m], level));
    end
  endfunction

  function void plain_price(int instrument);
    fair[instrument] = band_base(instrument) + 128;
  endfunction

  // --------------------------------------------------------------------------
  // Orders
  // --------------------------------------------------------------------------
  function logic [47:0] rest_order(int instrument, bit side, int price, int quantity, int tif = TIF_REST);
    int session = session_of(order_count++);
    msg_t msg = traffic.add(session, instrument, side, price, quantity, tif);
    traffic.send(msg, session / 256);
    return msg.client_id;
  endfunction

  function hsm_tb_order newest_order();
    return traffic.shadow_book.orders[$];
  endfunction

  function logic [47:0] cancel_order(hsm_tb_order order);
    msg_t msg = traffic.cancel(order.session, order.id, order.instrument);
    traffic.send(msg, order.session / 256);
    return msg.client_id;
  endfunction

  // Without lane probes the wait for a quiet lane ends after its first
  // 200 cycles
  task settle();
    backlog_ports();
    wait_sent();
    wait_lane_quiet();
    env.wait_cycles(100);
  endtask

  // Deep books on A, A-B, C and B-C two ticks out, small orders on B one tick
  // out. Every implied price then lies three or four ticks out, so nothing
  // crosses, and B's best totals stay the smaller source of four tops.
  task seed_strip(strip_t strip, int hot_orders);
    int deep[4] = '{strip.leg_a, strip.spread_ab, strip.leg_c, strip.spread_bc};
    catch_up_clock();
    foreach (deep[d])
      for (int side = 0; side < 2; side++)
        for (int k = 0; k < DEEP_ORDERS; k++)
          void'(rest_order(deep[d], side, fair[deep[d]] + (side ? 2 : -2), DEEP_QUANTITY));
    for (int k = 0; k < hot_orders; k++)
      for (int side = 0; side < 2; side++)
        void'(rest_order(strip.leg_b, side, fair[strip.leg_b] + (side ? 1 : -1), traffic.random.range(1, 3)));
    settle();
  endtask

  task seed_plain(int instrument, int orders);
    catch_up_clock();
    for (int k = 0; k < orders; k++)
      for (int side = 0; side < 2; side++)
        void'(rest_order(instrument, side, fair[instrument] + (side ? 1 : -1), traffic.random.range(1, 3)));
    settle();
  endtask

  // Resting orders of an instrument at one price, the given ones left out
  function void orders_at(int instrument, bit side, int price, ref hsm_tb_order found[$],
                          input bit skip[logic [25:0]]);
    found.delete();
    foreach (traffic.shadow_book.orders[i]) begin
      hsm_tb_order order = traffic.shadow_book.orders[i];
      if (!order.resting || order.instrument != instrument || order.side != side) continue;
      if (band_base(instrument) + order.level != price || skip.exists(order.id)) continue;
      found.push_back(order);
    end
  endfunction

  // ==========================================================================
  // Lane takes and outputs
  // ==========================================================================
  function longint take_cost(int index);
    lane_take_t take = hsm_tb_lane_log::takes[index];
    lane_take_t next = hsm_tb_lane_log::takes[index + 1];
    return next.cycle - take.cycle - (next.starved - take.starved);
  endfunction

  function bit probes_bound();
    expect_true(hsm_tb_lane_log::probes > 0, "lane probes bound (file list dv/tests/hsm_tb_figures.f)");
    return hsm_tb_lane_log::probes > 0;
  endfunction

  // Send, backlog the ports and wait for the lane, returning the range of takes
  task backlog_run(output int first, output int last);
    first = hsm_tb_lane_log::takes.size();
    backlog_ports();
    wait_sent();
    wait_lane_quiet();
    last = hsm_tb_lane_log::takes.size();
  endtask

  // Mean lane cycles a command of one op (any op for -1) over the settled
  // part of a backlogged run. The cycles of a command run from its take to
  // the next take, less the cycles in which the lane waited for a command.
  function real lane_window(string label, int first, int last, int op, output longint worst, output int commands);
    int start = first + SETTLE_COMMANDS;
    int stop = last - TAIL_COMMANDS;
    longint cycles = 0;
    worst = 0;
    commands = 0;
    for (int i = start; i < stop; i++) begin
      longint cost;
      if (op >= 0 && hsm_tb_lane_log::takes[i].op != op) continue;
      cost = take_cost(i);
      cycles += cost;
      commands++;
      if (cost > worst) worst = cost;
    end
    expect_true(commands > 0, {label, ": commands in the window"});
    return commands > 0 ? real'(cycles) / commands : 0.0;
  endfunction

  function int seq_position(logic [63:0] global_seq);
    return int'(longint'(global_seq) - env.config_.seq_base);
  endfunction

  function void note_position(int n);
    if (!outputs.exists(n)) outputs[n] = '{default: 0};
  endfunction

  // Outputs of every released message, after the models have run
  function void tally_outputs();
    outputs.delete();
    position_of.delete();
    foreach (env.released[n]) position_of[env.sequencer.queued[env.released[n]].msg.client_id] = n;
    foreach (env.md_monitor.beats[i]) begin
      md_t beat = env.md_monitor.beats[i];
      int n = seq_position(beat.global_seq);
      note_position(n);
      outputs[n].md_beats++;
      if (beat.kind == MD_IMPLIED) begin
        md_implied_t tops = md_implied_t'(beat);
        outputs[n].top_beats++;
        outputs[n].tops += tops.pair.two ? 2 : 1;
      end
    end
    foreach (env.book.updates[i]) begin
      md_t update = env.book.updates[i];
      int n = seq_position(update.global_seq);
      note_position(n);
      outputs[n].model_md_beats++;
      if (update.kind == MD_IMPLIED) begin
        md_implied_t tops = md_implied_t'(update);
        outputs[n].model_tops += tops.pair.two ? 2 : 1;
      end
    end
    foreach (env.report_monitor.beats[i]) begin
      report_t beat = env.report_monitor.beats[i];
      int n = seq_position(beat.global_seq);
      note_position(n);
      outputs[n].report_beats++;
    end
    foreach (env.book.reports[i]) begin
      report_t report = env.book.reports[i];
      int n = seq_position(report.global_seq);
      note_position(n);
      if (report.kind == RPT_FILL && report.aggressor) begin
        outputs[n].fills++;
        if (report.implied) outputs[n].implied_fills++;
      end
    end
  endfunction

  function bit outputs_of(logic [47:0] client_id, output message_outputs_t seen);
    seen = '{default: 0};
    if (!position_of.exists(client_id)) begin
      expect_true(0, $sformatf("message with client ID %0h released", client_id));
      return 0;
    end
    if (outputs.exists(position_of[client_id])) seen = outputs[position_of[client_id]];
    return 1;
  endfunction

  // Every command of the settled window changed wanted implied tops in the
  // model, so the figure belongs to the intended case
  function void check_tops(string label, int first, int last, int wanted);
    int off = 0;
    int shown = 0;
    for (int i = first + SETTLE_COMMANDS; i < last - TAIL_COMMANDS; i++) begin
      message_outputs_t seen;
      if (!outputs_of(hsm_tb_lane_log::takes[i].client_id, seen)) return;
      if (seen.model_tops != wanted) begin
        off++;
        if (shown++ < 3)
          $display("%s: command %0d changed %0d implied tops in the model", label, i, seen.model_tops);
      end
    end
    expect_true(off == 0, $sformatf("%s: every command changes %0d implied tops (%0d do not)", label, wanted, off));
  endfunction

  // ==========================================================================
  // Throughput of the spread mix
  // ==========================================================================
  task figure_throughput();
    int messages = 6000;
    int first_report;
    longint first_cycle[longint];
    longint window_cycle[2];
    logic [63:0] window_count[2];
    logic [63:0] released_total, journal_stall, router_stall;
    longint report_beats = 0, md_beats = 0, top_beats = 0, window_md = 0, model_md_beats = 0;
    int implied_fills = 0, fills = 0;
    bit window_done = 0;
    real rate;
    void'($value$plusargs("MESSAGES=%d", messages));

    start_strips(8191);
    traffic.heartbeat_percent = 0;
    traffic.bad_percent = 0;
    traffic.mass_percent = 0;
    traffic.control_percent = 0;
    traffic.cancel_percent = 15;
    traffic.replace_percent = 10;
    traffic.cross_percent = 20;
    traffic.spread_mix = 1;
    catch_up_clock();
    for (int i = 0; i < messages; i++) traffic.random_message();
    first_report = env.report_monitor.beats.size();
    backlog_ports();

    // Release rate over a window in which every port is backlogged
    fork
      begin
        while (env.report_monitor.beats.size() == first_report) env.wait_cycles(1);
        env.wait_cycles(RATE_SETTLE_CYCLES);
        env.apb.read64(REG_CNT_RELEASED, window_count[0]);
        window_cycle[0] = env.sys.monitor_cb.cycle;
        env.wait_cycles(RATE_WINDOW_CYCLES);
        env.apb.read64(REG_CNT_RELEASED, window_count[1]);
        window_cycle[1] = env.sys.monitor_cb.cycle;
        window_done = 1;
      end
    join_none

    wait_sent();
    finish_check("implied_figure_throughput", 600);
    env.apb.read64(REG_CNT_STALL_JOURNAL, journal_stall);
    env.apb.read64(REG_CNT_STALL_ROUTER, router_stall);
    env.apb.read64(REG_CNT_RELEASED, released_total);

    // The counter is trusted only after it agrees with the journal stream
    expect_true(released_total == 64'(env.released.size()),
                $sformatf("release counter %0d equals the %0d messages journaled", released_total,
                          env.released.size()));
    expect_true(env.released.size() == messages + 1,
                $sformatf("%0d messages and the opening walk released (%0d)", messages, env.released.size()));
    if (!window_done) begin
      expect_true(0, "release rate window reported");
      return;
    end

    // Output load of the mix
    foreach (env.book.reports[i])
      if (env.book.reports[i].kind == RPT_FILL && env.book.reports[i].aggressor) begin
        fills++;
        if (env.book.reports[i].implied) implied_fills++;
      end
    foreach (env.report_monitor.beats[i]) begin
      report_t beat = env.report_monitor.beats[i];
      if (seq_position(beat.global_seq) > 0) report_beats++;
    end
    foreach (env.book.updates[i]) begin
      md_t update = env.book.updates[i];
      if (seq_position(update.global_seq) > 0) model_md_beats++;
    end
    foreach (env.md_monitor.beats[i]) begin
      md_t beat = env.md_monitor.beats[i];
      if (seq_position(beat.global_seq) == 0) continue;
      md_beats++;
      if (beat.kind == MD_IMPLIED) top_beats++;
      if (env.md_monitor.cycles[i] >= window_cycle[0] && env.md_monitor.cycles[i] < window_cycle[1]) window_md++;
    end

    rate = real'(window_count[1] - window_count[0]) / real'(window_cycle[1] - window_cycle[0]);
    $display("implied_figure_throughput: spread mix on %0d lanes, release rate %0.4f messages a cycle, %0.1f M messages/s at 600 MHz over %0d cycles (target 300 M/s, measured on the traffic of the requirements by top_performance)",
             env.config_.num_lanes, rate, rate * 600.0, window_cycle[1] - window_cycle[0]);
    $display("implied_figure_throughput: %0d fills in the model, %0d of them implied, %0.2f report beats and %0.2f market-data beats a message (%0.2f implied top beats, model %0.2f beats), market-data port busy %0.3f of the window cycles",
             fills, implied_fills, real'(report_beats) / messages, real'(md_beats) / messages,
             real'(top_beats) / messages, real'(model_md_beats) / messages, real'(window_md) / real'(window_cycle[1] - window_cycle[0]));
    foreach (env.report_monitor.beats[i]) begin
      report_t beat = env.report_monitor.beats[i];
      longint n = seq_position(beat.global_seq);
      if (!first_cycle.exists(n)) first_cycle[n] = env.report_monitor.cycles[i];
    end
    if (first_cycle.exists(messages / 5) && first_cycle.exists(messages * 3 / 5)) begin
      rate = real'(messages * 3 / 5 - messages / 5) / real'(first_cycle[messages * 3 / 5] - first_cycle[messages / 5]);
      $display("implied_figure_throughput: output rate %0.3f messages a cycle, %0.1f M messages/s at 600 MHz, release held %0d cycles by the journal and %0d by the router",
               rate, rate * 600.0, journal_stall, router_stall);
    end else begin
      expect_true(0, "output rate window reported");
    end
    expect_true(implied_fills > 0, "implied fills in the spread mix");
  endtask

  // ==========================================================================
  // Hot strip outright
  // ==========================================================================
  function void hot_figure_judge(string label, int first[$], int last[$]);
    longint worst = 0, cycles = 0, beats = 0, beat_worst = 0, window_beats = 0, model_beats = 0;
    longint cycle_sum = 0;
    int commands = 0;
    real rate;
    foreach (first[w]) begin
      int start = first[w] + SETTLE_COMMANDS;
      int stop = last[w] - TAIL_COMMANDS;
      longint run_worst;
      int run_commands;
      void'(lane_window(label, first[w], last[w], -1, run_worst, run_commands));
      if (run_commands == 0) return;
      commands += run_commands;
      if (run_worst > worst) worst = run_worst;
      cycles += hsm_tb_lane_log::takes[stop].cycle - hsm_tb_lane_log::takes[start].cycle;
      for (int i = start; i < stop; i++) begin
        message_outputs_t seen;
        cycle_sum += take_cost(i);
        if (!outputs_of(hsm_tb_lane_log::takes[i].client_id, seen)) return;
        beats += seen.md_beats;
        model_beats += seen.model_md_beats;
        if (seen.md_beats > beat_worst) beat_worst = seen.md_beats;
      end
      foreach (env.md_monitor.cycles[i])
        if (env.md_monitor.cycles[i] >= hsm_tb_lane_log::takes[start].cycle &&
            env.md_monitor.cycles[i] < hsm_tb_lane_log::takes[stop].cycle)
          window_beats++;
      check_tops(label, first[w], last[w], HOT_TOPS);
    end
    rate = real'(commands) / real'(cycles);
    $display("implied_figure_hot: %s: %0d commands over %0d cycles, %0.1f M messages/s at 600 MHz (target 150), %0.2f lane cycles a command, %0d worst",
             label, commands, cycles, rate * 600.0, real'(cycle_sum) / commands, worst);
    $display("implied_figure_hot: %s: %0.2f market-data beats a message (model %0.2f), %0d worst (bound 3), market-data port %0.1f M beats/s at 600 MHz",
             label, real'(beats) / commands, real'(model_beats) / commands, beat_worst, 600.0 * window_beats / cycles);
    expect_true(commands * ORDER_CYCLES >= cycles, $sformatf("%s: %0.1f M/s reaches 150 M/s", label, rate * 600.0));
    expect_true(beat_worst <= HOT_MD_BEATS,
                $sformatf("%s: at most %0d market-data beats a message (%0d)", label, HOT_MD_BEATS, beat_worst));
  endfunction

  // Ticks that the best of B can lie away from its fair price while every
  // implied top that it sets stays inside its band. The deep books lie two
  // ticks out, so each top is two ticks and the distance away from its own
  // fair level.
  function int new_best_reach(strip_t strip);
    int members[4] = '{strip.leg_a, strip.leg_c, strip.spread_ab, strip.spread_bc};
    int reach = 255;
    foreach (members[m]) begin
      int level = fair[members[m]] - band_base(members[m]);
      if (level < reach) reach = level;
      if (255 - level < reach) reach = 255 - level;
    end
    return reach - 3;
  endfunction

  // Adds that each set a new best of B, bids climbing from reach ticks below
  // the fair price and asks falling from reach ticks above, then the
  // cancels that empty B again, oldest first, each behind the best
  task new_best_round(strip_t strip, int reach, ref int first[$], ref int last[$]);
    hsm_tb_order placed[$];
    int price = fair[strip.leg_b];
    int run_first, run_last;
    catch_up_clock();
    for (int i = 0; i < reach; i++) begin
      void'(rest_order(strip.leg_b, BUY, price - reach + i, traffic.random.range(1, 3)));
      placed.push_back(newest_order());
      void'(rest_order(strip.leg_b, SELL, price + reach - i, traffic.random.range(1, 3)));
      placed.push_back(newest_order());
    end
    backlog_run(run_first, run_last);
    first.push_back(run_first);
    last.push_back(run_last);
    catch_up_clock();
    foreach (placed[k]) void'(cancel_order(placed[k]));
    settle();
  endtask

    task figure_hot();
    strip_t strip, climb;
    hsm_tb_order joined[$];
    int adds = 2400;
    int cancels = 1600;
    int first[3][$], last[3][$];
    int run_first, run_last;
    int reach;
    bit used[int];
    if (!probes_bound()) return;
    start_strips(60);
    if (!find_strip(0, used, strip) || !find_strip(0, used, climb)) return;
    strip_prices(strip);
    strip_prices(climb);
    seed_strip(strip, 40);
    seed_strip(climb, 0);

    // Adds joining B's best bid or best ask
    catch_up_clock();
    for (int i = 0; i < adds; i++) begin
      bit side = traffic.random.chance(50);
      void'(rest_order(strip.leg_b, side, fair[strip.leg_b] + (side ? 1 : -1), traffic.random.range(1, 3)));
      joined.push_back(newest_order());
    end
    backlog_run(run_first, run_last);
    first[0].push_back(run_first);
    last[0].push_back(run_last);

    // Cancels at B's best, never of a seeded order, so no best level empties
    catch_up_clock();
    for (int i = 0; i < cancels; i++) begin
      int pick = traffic.random.below(joined.size());
      void'(cancel_order(joined[pick]));
      joined.delete(pick);
    end
    backlog_run(run_first, run_last);
    first[1].push_back(run_first);
    last[1].push_back(run_last);

    // Adds at a new best of the outright of a second strip, whose own book
    // is empty
    reach = new_best_reach(climb);
    expect_true(2 * reach >= NEW_BEST_RUN, $sformatf("new bests over %0d ticks each side, at least %0d adds a run",
                                                     reach, NEW_BEST_RUN));
    for (int r = 0; r < NEW_BEST_ROUNDS && 2 * reach >= NEW_BEST_RUN; r++)
      new_best_round(climb, reach, first[2], last[2]);

    finish_check("implied_figure_hot", 400);
    expect_true(rejects() == 0, $sformatf("every command accepted (%0d rejects)", rejects()));
    tally_outputs();
    $display("implied_figure_hot: outright %0d in spreads %0d and %0d, legs %0d and %0d", strip.leg_b, strip.spread_ab,
             strip.spread_bc, strip.leg_a, strip.leg_c);
    $display("implied_figure_hot: new bests on outright %0d in spreads %0d and %0d, %0d ticks each side",
             climb.leg_b, climb.spread_ab, climb.spread_bc, reach);
    hot_figure_judge("adds joining a best level", first[0], last[0]);
    hot_figure_judge("cancels at a best level", first[1], last[1]);
    hot_figure_judge("adds at a new best level", first[2], last[2]);
  endtask

  // ==========================================================================
  // Latency of implied fills
  // ==========================================================================
  // Acknowledgement and first fill of one aggressor, sent with nothing else
  // in the engine
  task latency_trial(string label, int instrument, bit side, int price, ref longint worst[2], input bit implied);
    msg_t take;
    logic [25:0] id;
    longint ack, fill;
    bit flagged = 0;
    int port;
    take = traffic.add(session_of(order_count++), instrument, side, price, 10);
    port = int'(take.session) / 256;
    traffic.clock_ns = now_ns();
    traffic.send(take, port, 0);
    id = traffic.last_order_id();
    env.wait_cycles(200);
    ack = port_latency(take.client_id, RPT_ACK);
    fill = port_latency(take.client_id, RPT_FILL, id);
    foreach (env.report_monitor.beats[i]) begin
      report_t report = env.report_monitor.beats[i];
      if (report.kind == RPT_FILL && report.order_id == id) begin
        flagged = report.implied;
        break;
      end
    end
    expect_true(ack >= 0 && fill >= 0, {label, ": acknowledgement and fill seen at the report port"});
    expect_true(flagged == implied, $sformatf("%s: first fill %0s", label, implied ? "implied" : "real"));
    ack -= ingress_cycles;
    fill -= ingress_cycles;
    $display("implied_figure_latency: %s: release to acknowledgement %0d cycles, to first fill %0d cycles", label, ack,
             fill);
    if (ack > worst[0]) worst[0] = ack;
    if (fill > worst[1]) worst[1] = fill;
  endtask

  task figure_latency();
    longint implied_worst[2] = '{0, 0};
    longint real_worst[2] = '{0, 0};
    bit used[int];
    start_strips(0);
    for (int lane = 0; lane < env.config_.num_lanes; lane++) begin
      strip_t strip;
      int plain = find_plain(lane, used);
      if (!find_strip(lane, used, strip) || plain < 0) continue;
      strip_prices(strip);
      plain_price(plain);

      // Implied in: A bid less B ask gives the A-B bid
      traffic.clock_ns = now_ns();
      void'(rest_order(strip.leg_a, BUY, fair[strip.leg_a], 10));
      void'(rest_order(strip.leg_b, SELL, fair[strip.leg_b], 10));
      env.wait_cycles(200);
      latency_trial($sformatf("lane %0d, spread %0d sells into its implied bid", lane, strip.spread_ab),
                    strip.spread_ab, SELL, fair[strip.leg_a] - fair[strip.leg_b], implied_worst, 1);

      // Implied out: A-B bid plus B bid gives the A bid
      traffic.clock_ns = now_ns();
      void'(rest_order(strip.spread_ab, BUY, fair[strip.spread_ab], 10));
      void'(rest_order(strip.leg_b, BUY, fair[strip.leg_b], 10));
      env.wait_cycles(200);
      latency_trial($sformatf("lane %0d, outright %0d sells into its implied bid", lane, strip.leg_a), strip.leg_a,
                    SELL, fair[strip.spread_ab] + fair[strip.leg_b], implied_worst, 1);

      // Real fill on an outright without spreads, for comparison
      traffic.clock_ns = now_ns();
      void'(rest_order(plain, SELL, fair[plain], 10));
      env.wait_cycles(200);
      latency_trial($sformatf("lane %0d, outright %0d without spreads buys a real ask", lane, plain), plain, BUY,
                    fair[plain], real_worst, 0);
    end
    finish_check("implied_figure_latency");
    expect_true(rejects() == 0, $sformatf("every command accepted (%0d rejects)", rejects()));
    $display("implied_figure_latency: implied first fill: release to acknowledgement %0d cycles (target 24), release to first fill %0d cycles (target 32); real fill %0d and %0d; ingress allowance %0d cycles",
             implied_worst[0], implied_worst[1], real_worst[0], real_worst[1], ingress_cycles);
    expect_true(implied_worst[0] <= ACK_CYCLES, $sformatf("acknowledgement latency %0d <= 24", implied_worst[0]));
    expect_true(implied_worst[1] <= FIRST_FILL_CYCLES, $sformatf("first implied fill latency %0d <= 32",
                                                                 implied_worst[1]));
  endtask

  // ==========================================================================
  // Lane cycles with relations
  // ==========================================================================
  // Backlogged runs on one outright: adds behind the best, adds joining the
  // best, cancels at the best and pairs of a new best and its cancel
  task cycle_runs(int instrument, int hot_orders, ref int first[4], ref int last[4]);
    hsm_tb_order joined[$];
    hsm_tb_order found[$];
    bit none[logic [25:0]];
    int price = fair[instrument];

    catch_up_clock();
    for (int i = 0; i < 400; i++) begin
      bit side = traffic.random.chance(50);
      int away = 3 + i % 6;
      void'(rest_order(instrument, side, side ? price + away : price - away, 1));
    end
    backlog_run(first[0], last[0]);

    catch_up_clock();
    for (int i = 0; i < 300; i++) begin
      bit side = traffic.random.chance(50);
      void'(rest_order(instrument, side, side ? price + 1 : price - 1, traffic.random.range(1, 3)));
      joined.push_back(newest_order());
    end
    backlog_run(first[1], last[1]);

    catch_up_clock();
    for (int i = 0; i < 300; i++) begin
      int pick = traffic.random.below(joined.size());
      void'(cancel_order(joined[pick]));
      joined.delete(pick);
    end
    backlog_run(first[2], last[2]);

    // The add takes the empty level one tick above the best bid, and its
    // cancel empties that level again
    catch_up_clock();
    for (int i = 0; i < 200; i++) begin
      void'(rest_order(instrument, BUY, price, 1));
      void'(cancel_order(newest_order()));
    end
    backlog_run(first[3], last[3]);
    orders_at(instrument, BUY, price - 1, found, none);
    expect_true(found.size() >= hot_orders, $sformatf("best bid of instrument %0d kept its seeded orders", instrument));
  endtask

  // Each aggressor fills quantity lots against one-lot heads, with nothing
  // else in the engine but a resting add sent right behind it. The probe
  // counts no starved cycles while the lane is idle, so the take of that
  // add closes the aggressor's lane cycles instead.
  task fill_trial(int instrument, bit side, int price, int quantity, int follower, ref logic [47:0] clients[$],
                  ref logic [47:0] followers[$]);
    catch_up_clock();
    clients.push_back(rest_order(instrument, side, price, quantity, TIF_IOC));
    followers.push_back(rest_order(follower, BUY, fair[follower] - 20, 1));
    backlog_ports();
    wait_sent();
    env.wait_cycles(150);
  endtask

  // Market-data beats of one message and the cycles from its first to its
  // last beat
  function void md_span(logic [47:0] client_id, output longint beats, output longint span);
    longint first = -1, last = -1;
    beats = 0;
    span = 0;
    if (!position_of.exists(client_id)) return;
    foreach (env.md_monitor.beats[i]) begin
      md_t beat = env.md_monitor.beats[i];
      if (seq_position(beat.global_seq) != position_of[client_id]) continue;
      beats++;
      if (first < 0) first = env.md_monitor.cycles[i];
      last = env.md_monitor.cycles[i];
    end
    if (beats > 0) span = last - first + 1;
  endfunction

  // Lane cycles of each aggressor, checked against the fills the model gives it
  function real fill_cost(string label, logic [47:0] clients[$], logic [47:0] followers[$],
                          int take_of[logic [47:0]], int quantity, bit implied);
    longint cycles = 0;
    longint beats, span, beats_sum = 0, span_sum = 0;
    foreach (clients[c]) begin
      message_outputs_t seen;
      if (!take_of.exists(clients[c]) || !take_of.exists(followers[c]) || !outputs_of(clients[c], seen)) begin
        expect_true(0, $sformatf("%s: aggressor %0h and the add behind it taken by the lane", label, clients[c]));
        return 0.0;
      end
      expect_true(seen.fills == quantity && seen.implied_fills == (implied ? quantity : 0),
                  $sformatf("%s: %0d fills, %0d implied, in the model (%0d and %0d)", label, quantity,
                            implied ? quantity : 0, seen.fills, seen.implied_fills));
      expect_true(take_of[followers[c]] == take_of[clients[c]] + 1,
                  $sformatf("%s: the add behind aggressor %0h taken next", label, clients[c]));
      cycles += hsm_tb_lane_log::takes[take_of[followers[c]]].cycle - hsm_tb_lane_log::takes[take_of[clients[c]]].cycle;
      md_span(clients[c], beats, span);
      beats_sum += beats;
      span_sum += span;
    end
    $display("implied_figure_cycles: %s, %0d fills: %0.2f lane cycles, %0.1f market-data beats over %0.1f cycles of the port",
             label, quantity, real'(cycles) / clients.size(), real'(beats_sum) / clients.size(),
             real'(span_sum) / clients.size());
    return real'(cycles) / clients.size();
  endfunction

  task figure_cycles();
    strip_t hot, source_in, source_out;
    int plain, control;
    int first[2][4], last[2][4];
    int take_of[logic [47:0]];
    logic [47:0] in_clients[3][$], out_clients[3][$], real_clients[3][$];
    logic [47:0] in_followers[3][$], out_followers[3][$], real_followers[3][$];
    int quantities[3] = '{1, 2, 4};
    int in_price, out_price;
    string run_label[4] = '{"add behind the best", "add joining a best level", "cancel at a best level",
                            "add at a new best price"};
    bit used[int];
    if (!probes_bound()) return;
    start_strips(60);
    if (!find_strip(0, used, hot) || !find_strip(0, used, source_in) || !find_strip(0, used, source_out)) return;
    plain = find_plain(0, used);
    control = find_plain(0, used);
    if (plain < 0 || control < 0) return;
    strip_prices(hot);
    strip_prices(source_in);
    strip_prices(source_out);
    plain_price(plain);
    plain_price(control);
    seed_strip(hot, 8);
    seed_plain(plain, 8);

    // One-lot heads: A ask and B bid imply the A-B ask of one strip, A-B ask
    // and B ask the A ask of another, and a real ask of the control outright
    catch_up_clock();
    for (int k = 0; k < FILL_ORDERS; k++) begin
      void'(rest_order(source_in.leg_a, SELL, fair[source_in.leg_a] + 2, 1));
      void'(rest_order(source_in.leg_b, BUY, fair[source_in.leg_b] - 2, 1));
      void'(rest_order(source_out.spread_ab, SELL, fair[source_out.spread_ab] + 2, 1));
      void'(rest_order(source_out.leg_b, SELL, fair[source_out.leg_b] + 2, 1));
      void'(rest_order(control, SELL, fair[control] + 2, 1));
    end
    settle();
    in_price = fair[source_in.leg_a] + 2 - (fair[source_in.leg_b] - 2);
    out_price = fair[source_out.spread_ab] + 2 + fair[source_out.leg_b] + 2;

    cycle_runs(hot.leg_b, 8, first[0], last[0]);
    cycle_runs(plain, 8, first[1], last[1]);

    foreach (quantities[q])
      for (int t = 0; t < FILL_TRIALS; t++) begin
        fill_trial(source_in.spread_ab, BUY, in_price, quantities[q], plain, in_clients[q], in_followers[q]);
        fill_trial(source_out.leg_a, BUY, out_price, quantities[q], plain, out_clients[q], out_followers[q]);
        fill_trial(control, BUY, fair[control] + 2, quantities[q], plain, real_clients[q], real_followers[q]);
      end

    finish_check("implied_figure_cycles", 400);
    expect_true(rejects() == 0, $sformatf("every command accepted (%0d rejects)", rejects()));
    tally_outputs();
    foreach (hsm_tb_lane_log::takes[i]) take_of[hsm_tb_lane_log::takes[i].client_id] = i;

    // Backlogged runs
    for (int target = 0; target < 2; target++) begin
      string who = target == 0 ? $sformatf("outright %0d in two spreads", hot.leg_b) :
                                 $sformatf("outright %0d without spreads", plain);
      for (int r = 0; r < 4; r++) begin
        for (int op = OP_ADD; op <= OP_CANCEL; op++) begin
          string label = {who, ", ", op == OP_ADD ? run_label[r] : r == 3 ? "cancel emptying a best level" :
                                                                             run_label[r]};
          longint worst;
          int commands;
          real mean;
          if ((op == OP_CANCEL) != (r == 2) && r != 3) continue;
          mean = lane_window(label, first[target][r], last[target][r], op, worst, commands);
          $display("implied_figure_cycles: %s: %0.2f lane cycles a command, %0d worst, over %0d commands", label,
                   mean, worst, commands);

          // Stated bounds: the quiet add with relations, and the release
          // issue intervals without them
          if (r == 0 || target == 1)
            expect_true(mean <= QUIET_ADD_CYCLES, $sformatf("%s: %0.2f cycles within 4", label, mean));
        end
        check_tops({who, ", ", run_label[r]}, first[target][r], last[target][r], target == 0 && r > 0 ? HOT_TOPS : 0);
      end
    end

    // Implied fills against the real fill of the control outright
    begin
      real in_cost[3], out_cost[3], real_cost[3];
      real in_fill, out_fill, real_fill;
      foreach (quantities[q]) begin
        in_cost[q] = fill_cost("implied in", in_clients[q], in_followers[q], take_of, quantities[q], 1);
        out_cost[q] = fill_cost("implied out", out_clients[q], out_followers[q], take_of, quantities[q], 1);
        real_cost[q] = fill_cost("real", real_clients[q], real_followers[q], take_of, quantities[q], 0);
      end
      in_fill = (in_cost[2] - in_cost[0]) / (quantities[2] - quantities[0]);
      out_fill = (out_cost[2] - out_cost[0]) / (quantities[2] - quantities[0]);
      real_fill = (real_cost[2] - real_cost[0]) / (quantities[2] - quantities[0]);
      $display("implied_figure_cycles: implied in (spread %0d): %0.2f, %0.2f and %0.2f lane cycles for one, two and four fills, %0.2f cycles a fill (target at most 4)",
               source_in.spread_ab, in_cost[0], in_cost[1], in_cost[2], in_fill);
      $display("implied_figure_cycles: implied out (outright %0d): %0.2f, %0.2f and %0.2f lane cycles for one, two and four fills, %0.2f cycles a fill (target at most 4)",
               source_out.leg_a, out_cost[0], out_cost[1], out_cost[2], out_fill);
      $display("implied_figure_cycles: real fill (outright %0d without spreads): %0.2f, %0.2f and %0.2f lane cycles for one, two and four fills, %0.2f cycles a fill (target 2)",
               control, real_cost[0], real_cost[1], real_cost[2], real_fill);
      expect_true(in_fill <= IMPLIED_FILL_CYCLES, $sformatf("implied in: %0.2f cycles a fill within 4", in_fill));
      expect_true(out_fill <= IMPLIED_FILL_CYCLES, $sformatf("implied out: %0.2f cycles a fill within 4", out_fill));
      expect_true(real_fill <= FILL_CYCLES, $sformatf("real fill: %0.2f cycles a fill within 2", real_fill));
    end
  endtask

  // ==========================================================================
  // Lane SRAM accesses with relations
  // ==========================================================================
  localparam int ACCESS_CLASSES = 9;
  localparam int CLASS_ADD_BEHIND  = 0;
  localparam int CLASS_ADD_EMPTY   = 1;
  localparam int CLASS_ADD_JOIN    = 2;
  localparam int CLASS_ADD_BEST    = 3;
  localparam int CLASS_TAIL_BEHIND = 4;
  localparam int CLASS_ALONE       = 5;
  localparam int CLASS_TAIL_BEST   = 6;
  localparam int CLASS_MIDDLE_BEST = 7;
  localparam int CLASS_EMPTY_BEST  = 8;

  string access_label[ACCESS_CLASSES] = '{
      "add to an occupied level behind the best",
      "add to an empty level behind the best",
      "add joining the best level",
      "add at a new best price",
      "cancel of a tail behind the best",
      "cancel of an order alone behind the best",
      "cancel of the tail of the best level",
      "cancel in the middle of the best level",
      "cancel emptying the best level"
  };

  // Lane SRAM accesses other than free-queue transfers, and all of them
  longint counted_sum[3][ACCESS_CLASSES];
  longint counted_worst[3][ACCESS_CLASSES];
  longint lane_sum[3][ACCESS_CLASSES];
  longint free_sum[3][ACCESS_CLASSES];
  int class_commands[3][ACCESS_CLASSES];
  logic [47:0] class_clients[3][ACCESS_CLASSES][$];

  task single_access(int target, int access_class, msg_t msg, int port);
    ram_split_t split;
    longint counted;
    env.wait_cycles(60);
    hsm_ram_stats_pkg::clear();
    catch_up_clock();
    traffic.send(msg, port, 0);
    wait_sent();
    env.wait_cycles(120);
    split = ram_split();
    counted = lane_total(split) - split.free_queue;
    counted_sum[target][access_class] += counted;
    lane_sum[target][access_class] += lane_total(split);
    free_sum[target][access_class] += split.free_queue;
    if (counted > counted_worst[target][access_class]) counted_worst[target][access_class] = counted;
    class_commands[target][access_class]++;
    class_clients[target][access_class].push_back(msg.client_id);
  endtask

  task single_add(int target, int access_class, int instrument, int level);
    int session = session_of(order_count++);
    single_access(target, access_class, traffic.add(session, instrument, BUY, band_base(instrument) + level, 1),
                  session / 256);
  endtask

  task single_cancel(int target, int access_class, hsm_tb_order order);
    single_access(target, access_class, traffic.cancel(order.session, order.id, order.instrument),
                  order.session / 256);
  endtask

  // Every class on the bid side of one instrument, each command alone
  task access_classes(int target, int instrument);
    hsm_tb_order behind[$], empty[$], joined[$];
    int best = traffic.shadow_book.best_level(instrument, BUY);
    expect_true(best >= 12 + SINGLE_COMMANDS, $sformatf("instrument %0d has a best bid with room below", instrument));
    if (best < 12 + SINGLE_COMMANDS) return;
    catch_up_clock();
    void'(rest_order(instrument, BUY, band_base(instrument) + best - 2, 1));
    settle();

    for (int k = 0; k < SINGLE_COMMANDS; k++) begin
      single_add(target, CLASS_ADD_BEHIND, instrument, best - 2);
      behind.push_back(newest_order());
    end
    for (int k = 0; k < SINGLE_COMMANDS; k++) begin
      single_add(target, CLASS_ADD_EMPTY, instrument, best - 10 - k);
      empty.push_back(newest_order());
    end
    for (int k = 0; k < SINGLE_COMMANDS; k++) begin
      single_add(target, CLASS_ADD_JOIN, instrument, best);
      joined.push_back(newest_order());
    end

    // Newest first, so each cancel takes the tail of its level
    for (int k = SINGLE_COMMANDS - 1; k >= 0; k--) single_cancel(target, CLASS_TAIL_BEHIND, behind[k]);
    foreach (empty[k]) single_cancel(target, CLASS_ALONE, empty[k]);

    // The older half of the joined orders lies between the seeded orders and
    // the newer half
    for (int k = 0; k < SINGLE_COMMANDS / 2; k++) single_cancel(target, CLASS_MIDDLE_BEST, joined[k]);
    for (int k = SINGLE_COMMANDS - 1; k >= SINGLE_COMMANDS / 2; k--)
      single_cancel(target, CLASS_TAIL_BEST, joined[k]);

    for (int k = 0; k < SINGLE_COMMANDS; k++) begin
      single_add(target, CLASS_ADD_BEST, instrument, best + 1);
      single_cancel(target, CLASS_EMPTY_BEST, newest_order());
    end
  endtask

  task figure_sram();
    strip_t strip;
    int plain;
    int targets[3];
    string target_label[3];
    bit used[int];
    start_strips(0);
    if (!find_strip(0, used, strip)) return;
    plain = find_plain(0, used);
    if (plain < 0) return;
    strip_prices(strip);
    plain_price(plain);
    seed_strip(strip, 8);
    seed_plain(plain, 8);
    targets = '{plain, strip.leg_b, strip.spread_ab};
    target_label = '{$sformatf("outright %0d without spreads", plain),
                     $sformatf("outright %0d in two spreads", strip.leg_b),
                     $sformatf("spread %0d", strip.spread_ab)};
    foreach (targets[t]) access_classes(t, targets[t]);
    finish_check("implied_figure_sram", 400);
    expect_true(rejects() == 0, $sformatf("every command accepted (%0d rejects)", rejects()));
    tally_outputs();
    print_lane_rams();

    // Report every class beside the same commands on the outright without
    // spreads, which keeps the release figures
    for (int c = 0; c < ACCESS_CLASSES; c++) begin
      bit add = c <= CLASS_ADD_BEST;
      bit best_change = c == CLASS_ADD_JOIN || c == CLASS_ADD_BEST || c >= CLASS_TAIL_BEST;
      int allowance = c == CLASS_EMPTY_BEST ? NEW_BEST_READS : 0;
      int target_access = add ? ADD_ACCESSES : CANCEL_ACCESSES;
      for (int t = 0; t < 3; t++) begin
        int count = class_commands[t][c];
        if (count == 0) continue;
        $display("implied_figure_sram: %s, %s: %0.2f lane SRAM accesses a command without free-queue transfers, %0d worst, %0.2f with them (free queue %0.2f), over %0d commands",
                 target_label[t], access_label[c], real'(counted_sum[t][c]) / count, counted_worst[t][c],
                 real'(lane_sum[t][c]) / count, real'(free_sum[t][c]) / count, count);

        // The class must be the intended case in the model. A spread's own
        // best total is never the smaller source here, so only its best
        // price moves its tops.
        for (int k = 0; k < class_clients[t][c].size(); k++) begin
          message_outputs_t seen;
          bit tops_move = t == 1 ? best_change : t == 2 && (c == CLASS_ADD_BEST || c == CLASS_EMPTY_BEST);
          if (!outputs_of(class_clients[t][c][k], seen)) break;
          if (tops_move != (seen.model_tops > 0)) begin
            expect_true(0, $sformatf("%s, %s: command %0d changed %0d implied tops in the model", target_label[t],
                                     access_label[c], k, seen.model_tops));
            break;
          end
        end
        if (t == 0) continue;
        expect_true(counted_worst[t][c] <= counted_worst[0][c] + allowance,
                    $sformatf("%s, %s: worst %0d lane SRAM accesses within %0d without spreads plus %0d",
                              target_label[t], access_label[c], counted_worst[t][c], counted_worst[0][c], allowance));
        expect_true(counted_sum[t][c] * class_commands[0][c] <=
                    (counted_sum[0][c] + allowance * class_commands[0][c]) * count,
                    $sformatf("%s, %s: mean %0.2f lane SRAM accesses within %0.2f without spreads plus %0d",
                              target_label[t], access_label[c], real'(counted_sum[t][c]) / count,
                              real'(counted_sum[0][c]) / class_commands[0][c], allowance));
        expect_true(counted_worst[t][c] <= target_access,
                    $sformatf("%s, %s: worst %0d lane SRAM accesses besides free-queue transfers within %0d",
                              target_label[t], access_label[c], counted_worst[t][c], target_access));
      end
    end
  endtask

  // --------------------------------------------------------------------------
  // Dispatch
  // --------------------------------------------------------------------------
  virtual task run(string name);
    case (name)
      "implied_figure_throughput": figure_throughput();
      "implied_figure_hot":        figure_hot();
      "implied_figure_latency":    figure_latency();
      "implied_figure_cycles":     figure_cycles();
      "implied_figure_sram":       figure_sram();
      default:                     super.run(name);
    endcase
  endtask
endclass
