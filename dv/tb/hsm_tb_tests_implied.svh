// ============================================================================
// hsm_tb_tests_implied.svh : directed and random implied spread tests
// ============================================================================

class hsm_tb_tests_implied extends hsm_tb_tests_idle;

  localparam bit BUY  = 1'b0;
  localparam bit SELL = 1'b1;

  // Sessions: the taker and its mate share firm 3, the makers have firms
  // 4, 5, 1 and 2
  localparam int TAKER   = 0 * 256 + 2;
  localparam int MAKER_A = 1 * 256 + 2;
  localparam int MAKER_B = 2 * 256 + 2;
  localparam int MAKER_C = 3 * 256 + 2;
  localparam int OTHER   = 4 * 256 + 2;
  localparam int MATE    = 5 * 256 + 2;

  // Relation r of the directed tables: front, back and spread in a row
  localparam int FIRST_RELATION = 20;
  localparam int LEG_BASE       = 1000;
  localparam int SPREAD_BASE    = -128;

  typedef struct {
    logic [63:0] seq;
    int          instrument;
    bit          side;
    bit          exists;
    int          level;
    longint      quantity;
  } top_seen_t;

  typedef struct {
    bit aggressor;
    int session;
    int instrument;
    bit side;
    int quantity;
    int price;
    int leaves;
  } fill_want_t;

  fill_want_t wanted_fills[$];

  function new(hsm_tb_env env, bit [63:0] seed);
    super.new(env, seed);
  endfunction

  // ==========================================================================
  // Tables
  // ==========================================================================

  function int front(int relation);
    return FIRST_RELATION + 3 * relation;
  endfunction

  function int back(int relation);
    return FIRST_RELATION + 3 * relation + 1;
  endfunction

  function int spread(int relation);
    return FIRST_RELATION + 3 * relation + 2;
  endfunction

  // Relations 0 to count - 1 on lane 0, CLOSED until the opening walk,
  // beside the standard instruments
  function void relation_tables(int count, int spread_base = SPREAD_BASE, int leg_base = LEG_BASE);
    env.standard_tables();
    for (int r = 0; r < count; r++) begin
      env.config_.add_instrument(front(r), 0, front(r), leg_base, leg_base + 128, PHASE_CLOSED);
      env.config_.add_instrument(back(r), 0, back(r), leg_base, leg_base + 128, PHASE_CLOSED);
      env.config_.add_spread(spread(r), front(r), back(r), spread(r), spread_base, PHASE_CLOSED);
    end
  endfunction

  // A spread enters the table CLOSED and its relation turns active when the
  // walk opens its last instrument
  task start_relations();
    begin_test(60, 8, 64, 0);
    traffic.gap_max_ns = 20;
    traffic.send(traffic.control(0, ACTION_PHASE, 0, 1, PHASE_OPEN), 0);
  endtask

  // ==========================================================================
  // Stimulus
  // ==========================================================================

  function logic [47:0] place(int session, int instrument, bit side, int price, int quantity, int tif = TIF_REST,
                              bit market = 0, bit post_only = 0, int stp = STP_NONE, int display = 0);
    msg_t msg = traffic.add(session, instrument, side, price, quantity, tif, market, post_only, stp, display);
    traffic.send(msg, session / 256);
    return msg.client_id;
  endfunction

  function logic [47:0] phase_change(int instrument, int phase, bit all = 0);
    msg_t msg = traffic.control(0, ACTION_PHASE, instrument, all, phase);
    traffic.send(msg, 0);
    return msg.client_id;
  endfunction

  task stop_engine();
    wait_sent();
    env.drain();
    env.apb.write(REG_CTRL, 0);
    wait_idle();
  endtask

  task run_engine();
    env.apb.write(REG_CTRL, 1);
    if (traffic.clock_ns < now_ns() + 300) traffic.clock_ns = now_ns() + 300;
  endtask

  // ==========================================================================
  // Instrument table access
  // ==========================================================================

  // A table write through the environment, which checks the outcome against
  // the model's rules and passes an accepted write to the models. The code
  // worked out here must agree.
  task table_write(int instrument, table_entry_t value, int code, string what);
    int status;
    bit error;
    env.write_entry(instrument, value, status, error);
    if (code != TBL_OK && status == code) env.coverage.sample_table_refusal(code);
    expect_true(status == code && error == (code != TBL_OK),
                $sformatf("%s: instrument %0d INSTR_STATUS %0d PSLVERR %0b, expected %0d", what, instrument, status,
                          error, code));
  endtask

  function table_entry_t spread_value(int instrument, int front_leg, int back_leg, int phase = PHASE_HALTED,
                                      int base = SPREAD_BASE, int lane = 0);
    table_entry_t value;
    value.configured  = 1;
    value.lane        = lane;
    value.local_index = instrument;
    value.base        = base;
    value.reference   = base + 128;
    value.phase       = phase;
    value.kind        = KIND_SPREAD;
    value.front       = front_leg;
    value.back        = back_leg;
    return value;
  endfunction

  // Valid links of an entry as read back
  task read_links(int instrument, output int links[$]);
    table_entry_t value;
    logic [1:0] valid;
    int link0, link1;
    env.read_entry(instrument, value, valid, link0, link1);
    links.delete();
    if (valid[0]) links.push_back(link0);
    if (valid[1]) links.push_back(link1);
  endtask

  task expect_links(int instrument, int wanted[$], string what);
    int links[$];
    bit same;
    read_links(instrument, links);
    same = links.size() == wanted.size();
    foreach (wanted[i]) begin
      int found[$] = links.find_index(x) with (x == wanted[i]);
      if (found.size() == 0) same = 0;
    end
    expect_true(same, $sformatf("%s: instrument %0d links %p, expected %p", what, instrument, links, wanted));
  endtask

  // ==========================================================================
  // Outputs
  // ==========================================================================

  // The checks below read the beats seen at the ports, or with model_view
  // the model's, so that a disagreement of the model with a case worked out
  // here is told apart from one of the design
  bit model_view;

  function void view_reports(ref report_t reports[$]);
    reports.delete();
    if (model_view) reports = env.book.reports;
    else foreach (env.report_monitor.beats[i]) reports.push_back(env.report_monitor.beats[i]);
  endfunction

  function void view_updates(ref logic [255:0] updates[$]);
    updates.delete();
    if (model_view) foreach (env.book.updates[i]) updates.push_back(env.book.updates[i]);
    else updates = env.md_monitor.beats;
  endfunction

  function void check(bit condition, string what);
    expect_true(condition, {model_view ? "model: " : "port: ", what});
  endfunction

  // Sequence number of a message, from the first report that answers it
  function logic [63:0] seq_at(logic [47:0] client_id);
    report_t reports[$];
    view_reports(reports);
    foreach (reports[i]) if (reports[i].kind != RPT_FILL && reports[i].tail == client_id) return reports[i].global_seq;
    return '1;
  endfunction

  function int count_reports(int kind, int reason, logic [63:0] seq = '1);
    report_t reports[$];
    int count = 0;
    view_reports(reports);
    foreach (reports[i])
      if (reports[i].kind == kind && reports[i].reason == reason && (seq == '1 || reports[i].global_seq == seq))
        count++;
    return count;
  endfunction

  // An add acknowledged with no fill in its own message
  function void expect_rests(logic [47:0] client_id, string what);
    report_t reports[$];
    logic [63:0] seq = seq_at(client_id);
    int acks = 0, fills = 0;
    view_reports(reports);
    foreach (reports[i]) if (reports[i].global_seq == seq) begin
      if (reports[i].kind == RPT_ACK && reports[i].tail == client_id) acks++;
      if (reports[i].kind == RPT_FILL) fills++;
    end
    check(seq != '1 && acks == 1 && fills == 0, $sformatf("%s: %0d acknowledgements, %0d fills", what, acks, fills));
  endfunction

  function int quantity_filled(int session);
    report_t reports[$];
    int total = 0;
    view_reports(reports);
    foreach (reports[i])
      if (reports[i].kind == RPT_FILL && reports[i].aggressor && reports[i].session == 12'(session))
        total += int'(reports[i].quantity);
    return total;
  endfunction

  function top_seen_t top(int instrument, bit side, int level, longint quantity = 0);
    top_seen_t value;
    value.instrument = instrument;
    value.side       = side;
    value.exists     = level >= 0;
    value.level      = level >= 0 ? level : 0;
    value.quantity   = level >= 0 ? quantity : 0;
    return value;
  endfunction

  function top_seen_t top_of(logic [63:0] seq, implied_top_t field);
    top_seen_t value;
    value.seq        = seq;
    value.instrument = int'(field.instrument);
    value.side       = field.side;
    value.exists     = field.exists;
    value.level      = int'(field.level);
    value.quantity   = longint'(field.quantity);
    return value;
  endfunction

  function void tops_seen(ref top_seen_t tops[$]);
    logic [255:0] updates[$];
    tops.delete();
    view_updates(updates);
    foreach (updates[i]) begin
      md_implied_t beat = updates[i];
      if (int'(beat.kind) != MD_IMPLIED) continue;
      tops.push_back(top_of(beat.global_seq, beat.pair.first));
      if (beat.pair.two) tops.push_back(top_of(beat.global_seq, beat.pair.second));
    end
  endfunction

  function string top_text(top_seen_t value);
    if (!value.exists) return $sformatf("%0d/%s none", value.instrument, value.side ? "ask" : "bid");
    return $sformatf("%0d/%s level %0d qty %0d", value.instrument, value.side ? "ask" : "bid", value.level,
                     value.quantity);
  endfunction

  function bit same_top(top_seen_t seen, top_seen_t wanted);
    return seen.instrument == wanted.instrument && seen.side == wanted.side && seen.exists == wanted.exists &&
           seen.level == wanted.level && seen.quantity == wanted.quantity;
  endfunction

  // The tops published by one message, in order, against a list worked out
  // by hand
  function void expect_tops(logic [63:0] seq, top_seen_t wanted[$], string what);
    top_seen_t tops[$], here[$];
    string seen_text = "", wanted_text = "";
    bit same;
    tops_seen(tops);
    foreach (tops[i]) if (tops[i].seq == seq) here.push_back(tops[i]);
    same = here.size() == wanted.size();
    foreach (here[i]) seen_text = {seen_text, " ", top_text(here[i])};
    foreach (wanted[i]) begin
      wanted_text = {wanted_text, " ", top_text(wanted[i])};
      if (i < here.size() && !same_top(here[i], wanted[i])) same = 0;
    end
    check(seq != '1 && same,
          $sformatf("%s: implied tops at seq %0d:%s, expected:%s", what, seq, seen_text, wanted_text));
  endfunction

  // Last top published for an instrument and side before a sequence number
  function top_seen_t last_top(int instrument, bit side, logic [63:0] last_seq = '1);
    top_seen_t tops[$];
    top_seen_t found = top(instrument, side, -1);
    tops_seen(tops);
    foreach (tops[i])
      if (tops[i].seq < last_seq && tops[i].instrument == instrument && tops[i].side == side) found = tops[i];
    return found;
  endfunction

  // Tops published with a price for an instrument and side, at one level
  // or at any (-1)
  function int exists_seen(int instrument, bit side, int level = -1);
    top_seen_t tops[$];
    int count = 0;
    tops_seen(tops);
    foreach (tops[i])
      if (tops[i].instrument == instrument && tops[i].side == side && tops[i].exists &&
          (level < 0 || tops[i].level == level))
        count++;
    return count;
  endfunction

  // A message publishes its tops once, after all its other market data
  function void expect_tops_last(logic [63:0] seq, string what);
    bit named[int];
    bit after_tops = 0, in_order = 1, once = 1;
    int tops = 0;
    logic [255:0] updates[$];
    view_updates(updates);
    foreach (updates[i]) begin
      md_implied_t beat = updates[i];
      if (beat.global_seq != seq) continue;
      if (int'(beat.kind) != MD_IMPLIED) begin
        if (after_tops) in_order = 0;
        continue;
      end
      after_tops = 1;
      for (int k = 0; k < (beat.pair.two ? 2 : 1); k++) begin
        implied_top_t field = k == 0 ? beat.pair.first : beat.pair.second;
        int key = int'(field.instrument) * 2 + int'(field.side);
        if (named.exists(key)) once = 0;
        named[key] = 1;
        tops++;
      end
    end
    check(seq != '1 && tops > 0 && in_order && once,
          $sformatf("%s: %0d implied tops at seq %0d, after the other updates %0b, each once %0b", what, tops, seq,
                    in_order, once));
  endfunction

  function void want_fill(bit aggressor, int session, int instrument, bit side, int quantity, int price, int leaves);
    fill_want_t value;
    value.aggressor  = aggressor;
    value.session    = session;
    value.instrument = instrument;
    value.side       = side;
    value.quantity   = quantity;
    value.price      = price;
    value.leaves     = leaves;
    wanted_fills.push_back(value);
  endfunction

  // One implied fill: aggressor, first source, second source
  function void want_implied(int taker, int instrument, bit side, int quantity, int price, int leaves,
                             int first_session, int first_instrument, bit first_side, int first_price,
                             int first_leaves, int second_session, int second_instrument, bit second_side,
                             int second_price, int second_leaves);
    want_fill(1, taker, instrument, side, quantity, price, leaves);
    want_fill(0, first_session, first_instrument, first_side, quantity, first_price, first_leaves);
    want_fill(0, second_session, second_instrument, second_side, quantity, second_price, second_leaves);
  endfunction

  function string fill_text(fill_want_t value);
    return $sformatf("%s session %0d instrument %0d side %0d qty %0d price %0d leaves %0d",
                     value.aggressor ? "aggressor" : "source", value.session, value.instrument, value.side,
                     value.quantity, value.price, value.leaves);
  endfunction

  function fill_want_t fill_of(report_t report);
    fill_want_t value;
    value.aggressor  = report.aggressor;
    value.session    = int'(report.session);
    value.instrument = int'(report.instrument);
    value.side       = report.side;
    value.quantity   = int'(report.quantity);
    value.price      = int'($signed(report.tail[31:0]));
    value.leaves     = int'(report.tail[47:32]);
    return value;
  endfunction

  // Implied fill reports against the wanted list, and one implied trade for
  // each of them
  function void check_implied_fills(string name);
    report_t reports[$], fills[$];
    logic [255:0] updates[$];
    md_t trades[$];
    view_reports(reports);
    view_updates(updates);
    foreach (reports[i]) if (reports[i].kind == RPT_FILL && reports[i].implied) fills.push_back(reports[i]);
    foreach (updates[i]) begin
      md_t update = updates[i];
      if (update.kind == MD_TRADE && update.implied) trades.push_back(update);
    end
    check(fills.size() == wanted_fills.size(),
          $sformatf("%s: %0d implied fill reports, expected %0d", name, fills.size(), wanted_fills.size()));
    foreach (wanted_fills[i]) begin
      fill_want_t seen;
      if (i >= fills.size()) break;
      seen = fill_of(fills[i]);
      check(seen == wanted_fills[i],
            $sformatf("%s: implied fill %0d is %s, expected %s", name, i, fill_text(seen), fill_text(wanted_fills[i])));
    end
    check(trades.size() == fills.size(),
          $sformatf("%s: %0d implied trades for %0d implied fills", name, trades.size(), fills.size()));
    foreach (fills[i]) begin
      bit side;
      if (i >= trades.size()) break;
      side = fills[i].aggressor ? fills[i].side : !fills[i].side;
      check(trades[i].instrument == fills[i].instrument && trades[i].side == side &&
            trades[i].price == fills[i].tail[31:0] && trades[i].quantity == 32'(fills[i].quantity),
            $sformatf("%s: implied trade %0d instrument %0d side %0d price %0d qty %0d", name, i,
                      trades[i].instrument, trades[i].side, $signed(trades[i].price), trades[i].quantity));
    end
  endfunction

  // Fill reports of one message, real and implied, in order
  function void fills_at(logic [63:0] seq, ref report_t fills[$]);
    report_t reports[$];
    view_reports(reports);
    fills.delete();
    foreach (reports[i]) if (reports[i].kind == RPT_FILL && reports[i].global_seq == seq) fills.push_back(reports[i]);
  endfunction

  function int implied_fills_seen();
    int count = 0;
    foreach (env.report_monitor.beats[i]) begin
      report_t report = env.report_monitor.beats[i];
      if (report.kind == RPT_FILL && report.implied && report.aggressor) count++;
    end
    return count;
  endfunction

  // Trades and level updates of one message, in order, against a list
  // worked out by hand. Implied top beats are left out.
  typedef struct {
    int     kind;
    int     instrument;
    bit     side;
    int     price;
    longint quantity;
    bit     implied;
  } md_want_t;

  function md_want_t md_item(int kind, int instrument, bit side, int price, longint quantity, bit implied);
    md_want_t value;
    value.kind       = kind;
    value.instrument = instrument;
    value.side       = side;
    value.price      = price;
    value.quantity   = quantity;
    value.implied    = implied;
    return value;
  endfunction

  function void md_level(ref md_want_t list[$], input int instrument, bit side, int price, longint total);
    list.push_back(md_item(MD_LEVEL, instrument, side, price, total, 0));
  endfunction

  function void md_trade(ref md_want_t list[$], input int instrument, bit side, int price, longint quantity);
    list.push_back(md_item(MD_TRADE, instrument, side, price, quantity, 0));
  endfunction

  // Three trades of one implied fill. A source trades on the side opposite
  // its own order.
  function void md_implied(ref md_want_t list[$], input int quantity, int instrument, bit side, int price,
                           int first_instrument, bit first_side, int first_price, int second_instrument,
                           bit second_side, int second_price);
    list.push_back(md_item(MD_TRADE, instrument, side, price, quantity, 1));
    list.push_back(md_item(MD_TRADE, first_instrument, !first_side, first_price, quantity, 1));
    list.push_back(md_item(MD_TRADE, second_instrument, !second_side, second_price, quantity, 1));
  endfunction

  function string md_want_text(md_want_t value);
    return $sformatf("%s %0d/%s %0d x %0d", value.kind == MD_LEVEL ? "level" :
                     value.implied ? "implied trade" : value.kind == MD_TRADE ? "trade" : "other", value.instrument,
                     value.side ? "ask" : "bid", value.price, value.quantity);
  endfunction

  function void expect_md(logic [63:0] seq, md_want_t wanted[$], string what);
    logic [255:0] updates[$];
    md_want_t here[$];
    string seen_text = "", wanted_text = "";
    bit same;
    view_updates(updates);
    foreach (updates[i]) begin
      md_t update = updates[i];
      if (update.global_seq != seq || int'(update.kind) == MD_IMPLIED) continue;
      here.push_back(md_item(int'(update.kind), int'(update.instrument), update.side, int'($signed(update.price)),
                             longint'(update.quantity), update.implied));
    end
    same = here.size() == wanted.size();
    foreach (here[i]) seen_text = {seen_text, "\n    ", md_want_text(here[i])};
    foreach (wanted[i]) begin
      wanted_text = {wanted_text, "\n    ", md_want_text(wanted[i])};
      if (i < here.size() && here[i] != wanted[i]) same = 0;
    end
    check(seq != '1 && same, $sformatf("%s: market data at seq %0d:%s\n  expected:%s", what, seq, seen_text,
                                       wanted_text));
  endfunction

  // ==========================================================================
  // Implied in and out
  // ==========================================================================

  // Each relation takes one case: spread buy and sell (implied in), front
  // buy and sell, back buy and sell (implied out)
  task implied_in_out();
    relation_tables(6);
    start_relations();

    // Spread buy on F ask - K bid = 10
    void'(place(MAKER_A, front(0), SELL, 1110, 30));
    void'(place(MAKER_B, back(0), BUY, 1100, 20));
    void'(place(TAKER, spread(0), BUY, 10, 15));
    want_implied(TAKER, spread(0), BUY, 15, 10, 0, MAKER_A, front(0), SELL, 1110, 15, MAKER_B, back(0), BUY, 1100, 5);

    // Spread sell on F bid - K ask = 5, the rest rests
    void'(place(MAKER_A, front(1), BUY, 1100, 25));
    void'(place(MAKER_B, back(1), SELL, 1095, 40));
    void'(place(TAKER, spread(1), SELL, 5, 30));
    want_implied(TAKER, spread(1), SELL, 25, 5, 5, MAKER_A, front(1), BUY, 1100, 0, MAKER_B, back(1), SELL, 1095, 15);

    // Front buy on S ask + K ask = 1,103
    void'(place(MAKER_A, spread(2), SELL, 3, 10));
    void'(place(MAKER_B, back(2), SELL, 1100, 50));
    void'(place(TAKER, front(2), BUY, 1105, 25));
    want_implied(TAKER, front(2), BUY, 10, 1103, 15, MAKER_A, spread(2), SELL, 3, 0, MAKER_B, back(2), SELL, 1100, 40);

    // Front sell on S bid + K bid = 1,048
    void'(place(MAKER_A, spread(3), BUY, -2, 12));
    void'(place(MAKER_B, back(3), BUY, 1050, 12));
    void'(place(TAKER, front(3), SELL, 1040, 12));
    want_implied(TAKER, front(3), SELL, 12, 1048, 0, MAKER_A, spread(3), BUY, -2, 0, MAKER_B, back(3), BUY, 1050, 0);

    // Back buy on F ask - S bid = 1,105
    void'(place(MAKER_A, front(4), SELL, 1120, 8));
    void'(place(MAKER_B, spread(4), BUY, 15, 20));
    void'(place(TAKER, back(4), BUY, 1105, 8));
    want_implied(TAKER, back(4), BUY, 8, 1105, 0, MAKER_A, front(4), SELL, 1120, 0, MAKER_B, spread(4), BUY, 15, 12);

    // Back sell on F bid - S ask = 1,100, the rest rests
    void'(place(MAKER_A, front(5), BUY, 1080, 40));
    void'(place(MAKER_B, spread(5), SELL, -20, 16));
    void'(place(TAKER, back(5), SELL, 1090, 50));
    want_implied(TAKER, back(5), SELL, 16, 1100, 34, MAKER_A, front(5), BUY, 1080, 24, MAKER_B, spread(5), SELL, -20,
                 0);

    wait_sent();
    finish_check("implied_in_out");
    for (int view = 0; view < 2; view++) begin
      model_view = view;
      check_implied_fills("implied_in_out");
    end
  endtask

  // ==========================================================================
  // Equal prices
  // ==========================================================================

  // Real liquidity goes first at an equal price. Of two spreads of one
  // outright at an equal price, the lower spread number goes first, although
  // the other relation's orders came first.
  task implied_priority();
    int outright, back_low, spread_low, back_high, spread_high;
    logic [47:0] taker_real, taker_two;
    report_t fills[$];
    relation_tables(1);
    outright    = front(1);
    back_low    = back(1);
    spread_low  = spread(1);
    back_high   = back(1) + 2;
    spread_high = spread(1) + 2;
    env.config_.add_instrument(outright, 0, outright, LEG_BASE, LEG_BASE + 128, PHASE_CLOSED);
    env.config_.add_instrument(back_low, 0, back_low, LEG_BASE, LEG_BASE + 128, PHASE_CLOSED);
    env.config_.add_instrument(back_high, 0, back_high, LEG_BASE, LEG_BASE + 128, PHASE_CLOSED);
    env.config_.add_spread(spread_low, outright, back_low, spread_low, SPREAD_BASE, PHASE_CLOSED);
    env.config_.add_spread(spread_high, outright, back_high, spread_high, SPREAD_BASE, PHASE_CLOSED);
    start_relations();

    // Real F ask and implied F ask both at 1,103
    void'(place(MAKER_C, front(0), SELL, 1103, 5));
    void'(place(MAKER_A, spread(0), SELL, 3, 10));
    void'(place(MAKER_B, back(0), SELL, 1100, 10));
    taker_real = place(TAKER, front(0), BUY, 1103, 12);
    want_implied(TAKER, front(0), BUY, 7, 1103, 0, MAKER_A, spread(0), SELL, 3, 3, MAKER_B, back(0), SELL, 1100, 3);

    // Implied F asks of 1,103 from both relations, the higher spread first
    void'(place(MAKER_A, spread_high, SELL, 3, 9));
    void'(place(MAKER_B, back_high, SELL, 1100, 9));
    void'(place(MAKER_A, spread_low, SELL, 2, 6));
    void'(place(MAKER_B, back_low, SELL, 1101, 6));
    taker_two = place(TAKER, outright, BUY, 1103, 10);
    want_implied(TAKER, outright, BUY, 6, 1103, 4, MAKER_A, spread_low, SELL, 2, 0, MAKER_B, back_low, SELL, 1101, 0);
    want_implied(TAKER, outright, BUY, 4, 1103, 0, MAKER_A, spread_high, SELL, 3, 5, MAKER_B, back_high, SELL, 1100,
                 5);

    wait_sent();
    finish_check("implied_priority");
    for (int view = 0; view < 2; view++) begin
      top_seen_t summed;
      model_view = view;
      check_implied_fills("implied_priority");
      fills_at(seq_at(taker_real), fills);
      check(fills.size() == 5 && !fills[0].implied && fills[0].aggressor && fills[0].quantity == 5 &&
            !fills[1].implied && fills[2].implied,
            $sformatf("real fill of 5 ahead of the implied fill at 1,103 (%0d fill reports)", fills.size()));
      summed = last_top(outright, SELL, seq_at(taker_two));
      check(same_top(summed, top(outright, SELL, 103, 15)),
            $sformatf("equal implied asks summed: %s", top_text(summed)));
    end
  endtask

  // ==========================================================================
  // Strip outright in two relations
  // ==========================================================================

  // B is the back leg of A-B and the front leg of B-C. A new best bid of B
  // changes four tops: the A bid, the C bid, the A-B ask and the B-C bid.
  // Both relations imply a B ask of 1,102, and a B buy takes A-B first.
  task implied_strip();
    int leg_a = FIRST_RELATION, leg_b = FIRST_RELATION + 1, leg_c = FIRST_RELATION + 2;
    int spread_ab = FIRST_RELATION + 3, spread_bc = FIRST_RELATION + 4;
    logic [47:0] summed, best_bid, gone;
    logic [25:0] id;
    env.standard_tables();
    env.config_.add_instrument(leg_a, 0, leg_a, LEG_BASE, LEG_BASE + 128, PHASE_CLOSED);
    env.config_.add_instrument(leg_b, 0, leg_b, LEG_BASE, LEG_BASE + 128, PHASE_CLOSED);
    env.config_.add_instrument(leg_c, 0, leg_c, LEG_BASE, LEG_BASE + 128, PHASE_CLOSED);
    env.config_.add_spread(spread_ab, leg_a, leg_b, spread_ab, SPREAD_BASE, PHASE_CLOSED);
    env.config_.add_spread(spread_bc, leg_b, leg_c, spread_bc, SPREAD_BASE, PHASE_CLOSED);
    start_relations();

    void'(place(MAKER_A, leg_a, SELL, 1110, 5));
    void'(place(MAKER_B, spread_ab, BUY, 8, 6));
    void'(place(MAKER_C, spread_bc, SELL, 12, 7));
    summed = place(OTHER, leg_c, SELL, 1090, 9);
    best_bid = place(TAKER, leg_b, BUY, 1100, 4);
    id = traffic.last_order_id();
    gone = sent(traffic.cancel(TAKER, id, leg_b), TAKER / 256);
    void'(place(TAKER, leg_b, BUY, 1102, 20));
    want_implied(TAKER, leg_b, BUY, 5, 1102, 15, MAKER_A, leg_a, SELL, 1110, 0, MAKER_B, spread_ab, BUY, 8, 1);
    want_implied(TAKER, leg_b, BUY, 7, 1102, 8, MAKER_C, spread_bc, SELL, 12, 0, OTHER, leg_c, SELL, 1090, 2);

    wait_sent();
    finish_check("implied_strip");
    for (int view = 0; view < 2; view++) begin
      model_view = view;
      check_implied_fills("implied_strip");
      expect_tops(seq_at(summed), '{top(leg_b, SELL, 102, 12)}, "equal B asks of both relations summed");
      expect_tops(seq_at(best_bid), '{top(leg_a, BUY, 108, 4), top(leg_c, BUY, 88, 4), top(spread_ab, SELL, 138, 4),
                                      top(spread_bc, BUY, 138, 4)}, "new best bid of B");
      expect_tops(seq_at(gone), '{top(leg_a, BUY, -1), top(leg_c, BUY, -1), top(spread_ab, SELL, -1),
                                  top(spread_bc, BUY, -1)}, "best bid of B cancelled");
    end
  endtask

  // ==========================================================================
  // Self-trade prevention on source orders
  // ==========================================================================

  // The taker buys the front leg. A real ask of 5 at 1,101 fills first, so
  // STP meets a source head in mid-sweep, at the implied ask 1,103 (S ask 3
  // plus K ask 1,100). Another firm's order waits behind each head.
  task implied_stp();
    int modes[7]       = '{STP_AGGRESSOR, STP_AGGRESSOR, STP_RESTING, STP_RESTING, STP_BOTH, STP_BOTH, STP_RESTING};
    bit mate_first[7]  = '{1, 0, 1, 0, 1, 0, 1};
    bit mate_second[7] = '{0, 1, 0, 1, 0, 1, 1};
    logic [47:0] both_heads;
    int stp_resting = 0, stp_aggressor = 0;
    relation_tables(7);
    start_relations();

    foreach (modes[c]) begin
      void'(place(MAKER_C, front(c), SELL, 1101, 5));
      void'(place(mate_first[c] ? MATE : MAKER_A, spread(c), SELL, 3, 10));
      void'(place(MAKER_C, spread(c), SELL, 3, 10));
      void'(place(mate_second[c] ? MATE : MAKER_B, back(c), SELL, 1100, 10));
      void'(place(OTHER, back(c), SELL, 1100, 10));
      if (c == 6) both_heads = place(TAKER, front(c), BUY, 1105, 20, TIF_REST, 0, 0, modes[c]);
      else void'(place(TAKER, front(c), BUY, 1105, 20, TIF_REST, 0, 0, modes[c]));
      if (modes[c] == STP_RESTING)
        want_implied(TAKER, front(c), BUY, 10, 1103, 5, mate_first[c] ? MAKER_C : MAKER_A, spread(c), SELL, 3, 0,
                     mate_second[c] ? OTHER : MAKER_B, back(c), SELL, 1100, 0);
      stp_resting += modes[c] == STP_AGGRESSOR ? 0 : int'(mate_first[c]) + int'(mate_second[c]);
      stp_aggressor += modes[c] == STP_RESTING ? 0 : 1;
    end

    wait_sent();
    finish_check("implied_stp");
    for (int view = 0; view < 2; view++) begin
      report_t reports[$];
      int order[$];
      logic [63:0] at;
      model_view = view;
      check_implied_fills("implied_stp");
      check(count_reports(RPT_CANCELLED, C_STP_RESTING) == stp_resting,
            $sformatf("%0d STP_RESTING cancels, expected %0d", count_reports(RPT_CANCELLED, C_STP_RESTING),
                      stp_resting));
      check(count_reports(RPT_CANCELLED, C_STP_AGGRESSOR) == stp_aggressor,
            $sformatf("%0d STP_AGGRESSOR cancels, expected %0d", count_reports(RPT_CANCELLED, C_STP_AGGRESSOR),
                      stp_aggressor));
      at = seq_at(both_heads);
      view_reports(reports);
      foreach (reports[i])
        if (reports[i].kind == RPT_CANCELLED && reports[i].global_seq == at)
          order.push_back(int'(reports[i].instrument));
      check(order.size() == 2 && order[0] == spread(6) && order[1] == back(6),
            $sformatf("both heads cancelled, first source first: %p", order));
    end
  endtask

  // ==========================================================================
  // Level updates of source levels
  // ==========================================================================

  // The taker buys F on the implied ask S ask + K ask. The first source (S)
  // has the higher instrument number, so source order and instrument order
  // differ. A kept source level is published once, at the end of its run.
  task implied_source_levels();
    logic [47:0] several, at_real, limit, ioc, both;
    md_want_t wanted[5][$];
    relation_tables(5);
    start_relations();

    // Three fills at one pair of levels
    void'(place(MAKER_A, spread(0), SELL, 3, 4));
    void'(place(MAKER_C, spread(0), SELL, 3, 6));
    void'(place(MAKER_B, back(0), SELL, 1100, 3));
    void'(place(OTHER, back(0), SELL, 1100, 20));
    several = place(TAKER, front(0), BUY, 1103, 9);
    want_implied(TAKER, front(0), BUY, 3, 1103, 6, MAKER_A, spread(0), SELL, 3, 1, MAKER_B, back(0), SELL, 1100, 0);
    want_implied(TAKER, front(0), BUY, 1, 1103, 5, MAKER_A, spread(0), SELL, 3, 0, OTHER, back(0), SELL, 1100, 19);
    want_implied(TAKER, front(0), BUY, 5, 1103, 0, MAKER_C, spread(0), SELL, 3, 1, OTHER, back(0), SELL, 1100, 14);
    md_implied(wanted[0], 3, front(0), BUY, 1103, spread(0), SELL, 3, back(0), SELL, 1100);
    md_implied(wanted[0], 1, front(0), BUY, 1103, spread(0), SELL, 3, back(0), SELL, 1100);
    md_implied(wanted[0], 5, front(0), BUY, 1103, spread(0), SELL, 3, back(0), SELL, 1100);
    md_level(wanted[0], spread(0), SELL, 3, 1);
    md_level(wanted[0], back(0), SELL, 1100, 14);

    // S empties mid-run, and the implied ask of 1,104 then ties the real
    // ask, so the run ends there. A second run follows the real level.
    void'(place(MAKER_A, spread(1), SELL, 3, 5));
    void'(place(MAKER_A, spread(1), SELL, 4, 10));
    void'(place(MAKER_B, back(1), SELL, 1100, 4));
    void'(place(OTHER, back(1), SELL, 1100, 30));
    void'(place(MAKER_C, front(1), SELL, 1104, 6));
    at_real = place(TAKER, front(1), BUY, 1104, 20);
    want_implied(TAKER, front(1), BUY, 4, 1103, 16, MAKER_A, spread(1), SELL, 3, 1, MAKER_B, back(1), SELL, 1100, 0);
    want_implied(TAKER, front(1), BUY, 1, 1103, 15, MAKER_A, spread(1), SELL, 3, 0, OTHER, back(1), SELL, 1100, 29);
    want_implied(TAKER, front(1), BUY, 9, 1104, 0, MAKER_A, spread(1), SELL, 4, 1, OTHER, back(1), SELL, 1100, 20);
    md_implied(wanted[1], 4, front(1), BUY, 1103, spread(1), SELL, 3, back(1), SELL, 1100);
    md_implied(wanted[1], 1, front(1), BUY, 1103, spread(1), SELL, 3, back(1), SELL, 1100);
    md_level(wanted[1], spread(1), SELL, 3, 0);
    md_level(wanted[1], back(1), SELL, 1100, 29);
    md_trade(wanted[1], front(1), BUY, 1104, 6);
    md_level(wanted[1], front(1), SELL, 1104, 0);
    md_implied(wanted[1], 9, front(1), BUY, 1104, spread(1), SELL, 4, back(1), SELL, 1100);
    md_level(wanted[1], spread(1), SELL, 4, 1);
    md_level(wanted[1], back(1), SELL, 1100, 20);

    // K empties, the next implied ask of 1,105 lies beyond the limit, and
    // S's update goes ahead of the resting remainder
    void'(place(MAKER_A, spread(2), SELL, 3, 10));
    void'(place(MAKER_B, back(2), SELL, 1100, 4));
    void'(place(OTHER, back(2), SELL, 1102, 10));
    limit = place(TAKER, front(2), BUY, 1104, 10);
    want_implied(TAKER, front(2), BUY, 4, 1103, 6, MAKER_A, spread(2), SELL, 3, 6, MAKER_B, back(2), SELL, 1100, 0);
    md_implied(wanted[2], 4, front(2), BUY, 1103, spread(2), SELL, 3, back(2), SELL, 1100);
    md_level(wanted[2], back(2), SELL, 1100, 0);
    md_level(wanted[2], spread(2), SELL, 3, 6);
    md_level(wanted[2], front(2), BUY, 1104, 6);

    // IOC whose remainder of 12 is cancelled after S empties
    void'(place(MAKER_A, spread(3), SELL, 3, 5));
    void'(place(MAKER_C, spread(3), SELL, 3, 3));
    void'(place(MAKER_B, back(3), SELL, 1100, 4));
    void'(place(OTHER, back(3), SELL, 1100, 10));
    ioc = place(TAKER, front(3), BUY, 1103, 20, TIF_IOC);
    want_implied(TAKER, front(3), BUY, 4, 1103, 16, MAKER_A, spread(3), SELL, 3, 1, MAKER_B, back(3), SELL, 1100, 0);
    want_implied(TAKER, front(3), BUY, 1, 1103, 15, MAKER_A, spread(3), SELL, 3, 0, OTHER, back(3), SELL, 1100, 9);
    want_implied(TAKER, front(3), BUY, 3, 1103, 12, MAKER_C, spread(3), SELL, 3, 0, OTHER, back(3), SELL, 1100, 6);
    md_implied(wanted[3], 4, front(3), BUY, 1103, spread(3), SELL, 3, back(3), SELL, 1100);
    md_implied(wanted[3], 1, front(3), BUY, 1103, spread(3), SELL, 3, back(3), SELL, 1100);
    md_implied(wanted[3], 3, front(3), BUY, 1103, spread(3), SELL, 3, back(3), SELL, 1100);
    md_level(wanted[3], spread(3), SELL, 3, 0);
    md_level(wanted[3], back(3), SELL, 1100, 6);

    // One fill empties both sources, then the next levels fill in part
    void'(place(MAKER_A, spread(4), SELL, 3, 5));
    void'(place(MAKER_C, spread(4), SELL, 4, 10));
    void'(place(MAKER_B, back(4), SELL, 1100, 5));
    void'(place(OTHER, back(4), SELL, 1101, 10));
    both = place(TAKER, front(4), BUY, 1110, 8);
    want_implied(TAKER, front(4), BUY, 5, 1103, 3, MAKER_A, spread(4), SELL, 3, 0, MAKER_B, back(4), SELL, 1100, 0);
    want_implied(TAKER, front(4), BUY, 3, 1105, 0, MAKER_C, spread(4), SELL, 4, 7, OTHER, back(4), SELL, 1101, 7);
    md_implied(wanted[4], 5, front(4), BUY, 1103, spread(4), SELL, 3, back(4), SELL, 1100);
    md_level(wanted[4], spread(4), SELL, 3, 0);
    md_level(wanted[4], back(4), SELL, 1100, 0);
    md_implied(wanted[4], 3, front(4), BUY, 1105, spread(4), SELL, 4, back(4), SELL, 1101);
    md_level(wanted[4], spread(4), SELL, 4, 7);
    md_level(wanted[4], back(4), SELL, 1101, 7);

    wait_sent();
    finish_check("implied_source_levels");
    for (int view = 0; view < 2; view++) begin
      model_view = view;
      check_implied_fills("implied_source_levels");
      expect_md(seq_at(several), wanted[0], "three fills at one pair of levels");
      expect_md(seq_at(at_real), wanted[1], "run ended by a real level");
      expect_md(seq_at(limit), wanted[2], "run ended by the limit");
      expect_md(seq_at(ioc), wanted[3], "run ended by an IOC remainder");
      expect_md(seq_at(both), wanted[4], "both sources emptied by one fill");
      check(count_reports(RPT_CANCELLED, C_IOC, seq_at(ioc)) == 1, "IOC remainder cancelled");
    end
  endtask

  // Self-trade prevention at a source head. MATE shares the taker's firm.
  task implied_source_stp();
    logic [47:0] aggressor, kept, emptied, both;
    md_want_t wanted[4][$];
    relation_tables(4);
    start_relations();

    // Cancel aggressor ends the run after one fill
    void'(place(MAKER_A, spread(0), SELL, 3, 4));
    void'(place(MATE, spread(0), SELL, 3, 5));
    void'(place(MAKER_B, back(0), SELL, 1100, 20));
    aggressor = place(TAKER, front(0), BUY, 1103, 10, TIF_REST, 0, 0, STP_AGGRESSOR);
    want_implied(TAKER, front(0), BUY, 4, 1103, 6, MAKER_A, spread(0), SELL, 3, 0, MAKER_B, back(0), SELL, 1100, 16);
    md_implied(wanted[0], 4, front(0), BUY, 1103, spread(0), SELL, 3, back(0), SELL, 1100);
    md_level(wanted[0], spread(0), SELL, 3, 5);
    md_level(wanted[0], back(0), SELL, 1100, 16);

    // Cancel resting of a first-source head whose level keeps orders
    void'(place(MAKER_A, spread(1), SELL, 3, 4));
    void'(place(MATE, spread(1), SELL, 3, 2));
    void'(place(MAKER_C, spread(1), SELL, 3, 10));
    void'(place(MAKER_B, back(1), SELL, 1100, 30));
    kept = place(TAKER, front(1), BUY, 1103, 10, TIF_REST, 0, 0, STP_RESTING);
    want_implied(TAKER, front(1), BUY, 4, 1103, 6, MAKER_A, spread(1), SELL, 3, 0, MAKER_B, back(1), SELL, 1100, 26);
    want_implied(TAKER, front(1), BUY, 6, 1103, 0, MAKER_C, spread(1), SELL, 3, 4, MAKER_B, back(1), SELL, 1100, 20);
    md_implied(wanted[1], 4, front(1), BUY, 1103, spread(1), SELL, 3, back(1), SELL, 1100);
    md_implied(wanted[1], 6, front(1), BUY, 1103, spread(1), SELL, 3, back(1), SELL, 1100);
    md_level(wanted[1], spread(1), SELL, 3, 4);
    md_level(wanted[1], back(1), SELL, 1100, 20);

    // Cancel resting that empties the first source's level
    void'(place(MAKER_A, spread(2), SELL, 3, 4));
    void'(place(MATE, spread(2), SELL, 3, 2));
    void'(place(MAKER_C, spread(2), SELL, 4, 10));
    void'(place(MAKER_B, back(2), SELL, 1100, 30));
    emptied = place(TAKER, front(2), BUY, 1104, 10, TIF_REST, 0, 0, STP_RESTING);
    want_implied(TAKER, front(2), BUY, 4, 1103, 6, MAKER_A, spread(2), SELL, 3, 0, MAKER_B, back(2), SELL, 1100, 26);
    want_implied(TAKER, front(2), BUY, 6, 1104, 0, MAKER_C, spread(2), SELL, 4, 4, MAKER_B, back(2), SELL, 1100, 20);
    md_implied(wanted[2], 4, front(2), BUY, 1103, spread(2), SELL, 3, back(2), SELL, 1100);
    md_level(wanted[2], spread(2), SELL, 3, 0);
    md_implied(wanted[2], 6, front(2), BUY, 1104, spread(2), SELL, 4, back(2), SELL, 1100);
    md_level(wanted[2], spread(2), SELL, 4, 4);
    md_level(wanted[2], back(2), SELL, 1100, 20);

    // Cancel both at the second source's head
    void'(place(MAKER_A, spread(3), SELL, 3, 10));
    void'(place(MAKER_B, back(3), SELL, 1100, 3));
    void'(place(MATE, back(3), SELL, 1100, 5));
    void'(place(OTHER, back(3), SELL, 1100, 10));
    both = place(TAKER, front(3), BUY, 1103, 10, TIF_REST, 0, 0, STP_BOTH);
    want_implied(TAKER, front(3), BUY, 3, 1103, 7, MAKER_A, spread(3), SELL, 3, 7, MAKER_B, back(3), SELL, 1100, 0);
    md_implied(wanted[3], 3, front(3), BUY, 1103, spread(3), SELL, 3, back(3), SELL, 1100);
    md_level(wanted[3], spread(3), SELL, 3, 7);
    md_level(wanted[3], back(3), SELL, 1100, 10);

    wait_sent();
    finish_check("implied_source_stp");
    for (int view = 0; view < 2; view++) begin
      model_view = view;
      check_implied_fills("implied_source_stp");
      expect_md(seq_at(aggressor), wanted[0], "cancel aggressor");
      expect_md(seq_at(kept), wanted[1], "cancel resting, level kept");
      expect_md(seq_at(emptied), wanted[2], "cancel resting, level emptied");
      expect_md(seq_at(both), wanted[3], "cancel both");
      check(count_reports(RPT_CANCELLED, C_STP_AGGRESSOR, seq_at(aggressor)) == 1 &&
            count_reports(RPT_CANCELLED, C_STP_RESTING, seq_at(kept)) == 1 &&
            count_reports(RPT_CANCELLED, C_STP_RESTING, seq_at(emptied)) == 1 &&
            count_reports(RPT_CANCELLED, C_STP_RESTING, seq_at(both)) == 1 &&
            count_reports(RPT_CANCELLED, C_STP_AGGRESSOR, seq_at(both)) == 1, "STP cancels of the four takers");
    end
  endtask

  // Both source heads of the same firm as the taker. Cancel aggressor stops
  // the sweep with both heads left resting. Cancel both cancels the two
  // heads, first source first, then the remainder, and the kept source
  // levels are published once the sweep stops.
  task implied_stp_heads();
    logic [47:0] aggressor, both;
    md_want_t wanted[2][$];
    relation_tables(2);
    start_relations();

    // Cancel aggressor
    void'(place(MATE, spread(0), SELL, 3, 5));
    void'(place(MAKER_C, spread(0), SELL, 3, 10));
    void'(place(MATE, back(0), SELL, 1100, 5));
    void'(place(OTHER, back(0), SELL, 1100, 10));
    aggressor = place(TAKER, front(0), BUY, 1103, 10, TIF_REST, 0, 0, STP_AGGRESSOR);

    // Cancel both
    void'(place(MATE, spread(1), SELL, 3, 5));
    void'(place(MAKER_C, spread(1), SELL, 3, 10));
    void'(place(MATE, back(1), SELL, 1100, 5));
    void'(place(OTHER, back(1), SELL, 1100, 10));
    both = place(TAKER, front(1), BUY, 1103, 10, TIF_REST, 0, 0, STP_BOTH);
    md_level(wanted[1], spread(1), SELL, 3, 10);
    md_level(wanted[1], back(1), SELL, 1100, 10);

    wait_sent();
    finish_check("implied_stp_heads");
    for (int view = 0; view < 2; view++) begin
      report_t reports[$];
      int instruments[$], reasons[$];
      logic [63:0] at;
      model_view = view;
      check_implied_fills("implied_stp_heads");
      expect_md(seq_at(aggressor), wanted[0], "cancel aggressor, both heads");
      expect_md(seq_at(both), wanted[1], "cancel both, both heads");
      check(count_reports(RPT_CANCELLED, C_STP_AGGRESSOR, seq_at(aggressor)) == 1 &&
            count_reports(RPT_CANCELLED, C_STP_RESTING, seq_at(aggressor)) == 0,
            "cancel aggressor: the taker alone is cancelled");
      at = seq_at(both);
      view_reports(reports);
      foreach (reports[i])
        if (reports[i].kind == RPT_CANCELLED && reports[i].global_seq == at) begin
          instruments.push_back(int'(reports[i].instrument));
          reasons.push_back(int'(reports[i].reason));
        end
      check(instruments.size() == 3 && instruments[0] == spread(1) && instruments[1] == back(1) &&
            instruments[2] == front(1) && reasons[0] == C_STP_RESTING && reasons[1] == C_STP_RESTING &&
            reasons[2] == C_STP_AGGRESSOR,
            $sformatf("cancel both: cancels on instruments %p with reasons %p", instruments, reasons));
    end
  endtask

  // Outright F in two spreads, as front leg of both. The low relation
  // implies asks of 1,103 and 1,105, the high one 1,104 and 1,106, so the
  // run goes low, high, low, high. The kept levels come out by spread
  // number and source, which is not instrument order.
  task implied_source_alternate();
    int outright, back_low, spread_low, back_high, spread_high;
    logic [47:0] taker;
    md_want_t wanted[$];
    relation_tables(1);
    outright    = front(1);
    back_low    = back(1);
    spread_low  = spread(1);
    back_high   = back(1) + 2;
    spread_high = spread(1) + 2;
    env.config_.add_instrument(outright, 0, outright, LEG_BASE, LEG_BASE + 128, PHASE_CLOSED);
    env.config_.add_instrument(back_low, 0, back_low, LEG_BASE, LEG_BASE + 128, PHASE_CLOSED);
    env.config_.add_instrument(back_high, 0, back_high, LEG_BASE, LEG_BASE + 128, PHASE_CLOSED);
    env.config_.add_spread(spread_low, outright, back_low, spread_low, SPREAD_BASE, PHASE_CLOSED);
    env.config_.add_spread(spread_high, outright, back_high, spread_high, SPREAD_BASE, PHASE_CLOSED);
    start_relations();

    void'(place(MAKER_A, spread_low, SELL, 2, 3));
    void'(place(MAKER_A, spread_low, SELL, 4, 10));
    void'(place(MAKER_B, back_low, SELL, 1101, 20));
    void'(place(MAKER_C, spread_high, SELL, 3, 4));
    void'(place(MAKER_C, spread_high, SELL, 5, 10));
    void'(place(OTHER, back_high, SELL, 1101, 20));
    taker = place(TAKER, outright, BUY, 1106, 20);
    want_implied(TAKER, outright, BUY, 3, 1103, 17, MAKER_A, spread_low, SELL, 2, 0, MAKER_B, back_low, SELL, 1101,
                 17);
    want_implied(TAKER, outright, BUY, 4, 1104, 13, MAKER_C, spread_high, SELL, 3, 0, OTHER, back_high, SELL, 1101,
                 16);
    want_implied(TAKER, outright, BUY, 10, 1105, 3, MAKER_A, spread_low, SELL, 4, 0, MAKER_B, back_low, SELL, 1101, 7);
    want_implied(TAKER, outright, BUY, 3, 1106, 0, MAKER_C, spread_high, SELL, 5, 7, OTHER, back_high, SELL, 1101,
                 13);
    md_implied(wanted, 3, outright, BUY, 1103, spread_low, SELL, 2, back_low, SELL, 1101);
    md_level(wanted, spread_low, SELL, 2, 0);
    md_implied(wanted, 4, outright, BUY, 1104, spread_high, SELL, 3, back_high, SELL, 1101);
    md_level(wanted, spread_high, SELL, 3, 0);
    md_implied(wanted, 10, outright, BUY, 1105, spread_low, SELL, 4, back_low, SELL, 1101);
    md_level(wanted, spread_low, SELL, 4, 0);
    md_implied(wanted, 3, outright, BUY, 1106, spread_high, SELL, 5, back_high, SELL, 1101);
    md_level(wanted, back_low, SELL, 1101, 7);
    md_level(wanted, spread_high, SELL, 5, 7);
    md_level(wanted, back_high, SELL, 1101, 13);

    wait_sent();
    finish_check("implied_source_alternate");
    for (int view = 0; view < 2; view++) begin
      model_view = view;
      check_implied_fills("implied_source_alternate");
      expect_md(seq_at(taker), wanted, "run over two relations");
    end
  endtask

  // ==========================================================================
  // Lane fill counter
  // ==========================================================================

  // Three real fills and four implied ones, with a spread aggressor among
  // them. FILLS of the lane and CNT_FILLS count an implied fill once.
  task implied_fill_counter();
    logic [63:0] lane_fills, engine_fills;
    longint expected[MAX_LANES];
    longint expected_all = 0;
    relation_tables(2);
    start_relations();

    // Two real fills before any source order rests
    void'(place(MAKER_C, front(0), SELL, 1105, 5));
    void'(place(MAKER_C, front(0), SELL, 1106, 5));
    void'(place(TAKER, front(0), BUY, 1106, 10));

    // An implied fill, then a real one, the remainder rests
    void'(place(MAKER_A, spread(0), SELL, 3, 3));
    void'(place(MAKER_B, back(0), SELL, 1100, 3));
    void'(place(MAKER_C, front(0), SELL, 1104, 2));
    void'(place(TAKER, front(0), BUY, 1104, 6));
    want_implied(TAKER, front(0), BUY, 3, 1103, 3, MAKER_A, spread(0), SELL, 3, 0, MAKER_B, back(0), SELL, 1100, 0);

    // Two implied fills on one pair of levels
    void'(place(MAKER_A, spread(1), SELL, 3, 2));
    void'(place(MAKER_C, spread(1), SELL, 3, 2));
    void'(place(MAKER_B, back(1), SELL, 1100, 10));
    void'(place(TAKER, front(1), BUY, 1103, 4));
    want_implied(TAKER, front(1), BUY, 2, 1103, 2, MAKER_A, spread(1), SELL, 3, 0, MAKER_B, back(1), SELL, 1100, 8);
    want_implied(TAKER, front(1), BUY, 2, 1103, 0, MAKER_C, spread(1), SELL, 3, 0, MAKER_B, back(1), SELL, 1100, 6);

    // Spread buy on the implied ask F ask - K bid = 20
    void'(place(MAKER_A, front(1), SELL, 1110, 5));
    void'(place(MAKER_B, back(1), BUY, 1090, 5));
    void'(place(TAKER, spread(1), BUY, 20, 3));
    want_implied(TAKER, spread(1), BUY, 3, 20, 0, MAKER_A, front(1), SELL, 1110, 2, MAKER_B, back(1), BUY, 1090, 2);

    wait_sent();
    finish_check("implied_fill_counter");
    for (int view = 0; view < 2; view++) begin
      model_view = view;
      check_implied_fills("implied_fill_counter");
    end

    // A trade update that is not implied is one fill, and an implied fill
    // is counted by its aggressor report
    foreach (env.book.updates[i]) begin
      md_t update = env.book.updates[i];
      if (update.kind == MD_TRADE && !update.implied) begin
        expected[env.config_.instr_lane[update.instrument]]++;
        expected_all++;
      end
    end
    foreach (env.book.reports[i]) begin
      report_t report = env.book.reports[i];
      if (report.kind == RPT_FILL && report.implied && report.aggressor) begin
        expected[env.config_.instr_lane[report.instrument]]++;
        expected_all++;
      end
    end
    expect_true(expected_all == 7, $sformatf("model gives %0d fills, the stimulus 3 real and 4 implied", expected_all));
    for (int l = 0; l < env.config_.num_lanes; l++) begin
      env.apb.read64(LANE_COUNTERS + 12'h40 * l + 12'h10, lane_fills);
      expect_true(lane_fills == 64'(expected[l]),
                  $sformatf("lane %0d FILLS reads %0d, model %0d", l, lane_fills, expected[l]));
    end
    env.apb.read64(REG_CNT_FILLS, engine_fills);
    expect_true(engine_fills == 64'(expected_all), $sformatf("CNT_FILLS reads %0d, model %0d", engine_fills,
                                                             expected_all));
  endtask

  // ==========================================================================
  // Icebergs at a source head
  // ==========================================================================

  // An iceberg head whose shown part is used up goes to the back of its
  // level, as the first source (relation 0) and as the second (relation 1)
  task implied_iceberg();
    relation_tables(2);
    start_relations();

    void'(place(MAKER_A, spread(0), SELL, 3, 30, TIF_REST, 0, 0, STP_NONE, 10));
    void'(place(MAKER_C, spread(0), SELL, 3, 5));
    void'(place(MAKER_B, back(0), SELL, 1100, 100));
    void'(place(TAKER, front(0), BUY, 1103, 18));
    want_implied(TAKER, front(0), BUY, 10, 1103, 8, MAKER_A, spread(0), SELL, 3, 20, MAKER_B, back(0), SELL, 1100, 90);
    want_implied(TAKER, front(0), BUY, 5, 1103, 3, MAKER_C, spread(0), SELL, 3, 0, MAKER_B, back(0), SELL, 1100, 85);
    want_implied(TAKER, front(0), BUY, 3, 1103, 0, MAKER_A, spread(0), SELL, 3, 17, MAKER_B, back(0), SELL, 1100, 82);

    void'(place(MAKER_A, spread(1), SELL, 3, 50));
    void'(place(MAKER_B, back(1), SELL, 1100, 12, TIF_REST, 0, 0, STP_NONE, 4));
    void'(place(MAKER_C, back(1), SELL, 1100, 6));
    void'(place(TAKER, front(1), BUY, 1103, 12));
    want_implied(TAKER, front(1), BUY, 4, 1103, 8, MAKER_A, spread(1), SELL, 3, 46, MAKER_B, back(1), SELL, 1100, 8);
    want_implied(TAKER, front(1), BUY, 6, 1103, 2, MAKER_A, spread(1), SELL, 3, 40, MAKER_C, back(1), SELL, 1100, 0);
    want_implied(TAKER, front(1), BUY, 2, 1103, 0, MAKER_A, spread(1), SELL, 3, 38, MAKER_B, back(1), SELL, 1100, 6);

    wait_sent();
    finish_check("implied_iceberg");
    for (int view = 0; view < 2; view++) begin
      model_view = view;
      check_implied_fills("implied_iceberg");
    end
  endtask

  // ==========================================================================
  // Band edges and negative spread prices
  // ==========================================================================

  // Spreads trade on -128 to 127, legs on 1,000 to 1,255. Even relations
  // imply a price at level 0 or 255 of the target band, odd ones the price
  // one tick beyond, which does not exist. A market IOC of 4 then tries it.
  task implied_band_edges();
    int target[12];
    bit liquidity[12];
    relation_tables(12);
    start_relations();

    // S bid at -128, then -129
    void'(place(MAKER_A, front(0), BUY, 1000, 10));
    void'(place(MAKER_B, back(0), SELL, 1128, 10));
    void'(place(MAKER_A, front(1), BUY, 1000, 10));
    void'(place(MAKER_B, back(1), SELL, 1129, 10));

    // S ask at 127, then 128
    void'(place(MAKER_A, front(2), SELL, 1227, 10));
    void'(place(MAKER_B, back(2), BUY, 1100, 10));
    void'(place(MAKER_A, front(3), SELL, 1228, 10));
    void'(place(MAKER_B, back(3), BUY, 1100, 10));

    // F ask at 1,000, then 999
    void'(place(MAKER_A, spread(4), SELL, -128, 10));
    void'(place(MAKER_B, back(4), SELL, 1128, 10));
    void'(place(MAKER_A, spread(5), SELL, -128, 10));
    void'(place(MAKER_B, back(5), SELL, 1127, 10));

    // F bid at 1,255, then 1,256
    void'(place(MAKER_A, spread(6), BUY, 127, 10));
    void'(place(MAKER_B, back(6), BUY, 1128, 10));
    void'(place(MAKER_A, spread(7), BUY, 127, 10));
    void'(place(MAKER_B, back(7), BUY, 1129, 10));

    // K ask at 1,000, then 999
    void'(place(MAKER_A, front(8), SELL, 1100, 10));
    void'(place(MAKER_B, spread(8), BUY, 100, 10));
    void'(place(MAKER_A, front(9), SELL, 1100, 10));
    void'(place(MAKER_B, spread(9), BUY, 101, 10));

    // K bid at 1,255, then 1,256
    void'(place(MAKER_A, front(10), BUY, 1200, 10));
    void'(place(MAKER_B, spread(10), SELL, -55, 10));
    void'(place(MAKER_A, front(11), BUY, 1200, 10));
    void'(place(MAKER_B, spread(11), SELL, -56, 10));

    // Market IOC orders against each
    for (int r = 0; r < 12; r++) begin
      int kind = r / 2;
      liquidity[r] = kind == 0 || kind == 3 || kind == 5 ? BUY : SELL;
      target[r] = kind < 2 ? spread(r) : kind < 4 ? front(r) : back(r);
      void'(place(TAKER, target[r], !liquidity[r], 0, 4, TIF_IOC, 1));
    end
    want_implied(TAKER, spread(0), SELL, 4, -128, 0, MAKER_A, front(0), BUY, 1000, 6, MAKER_B, back(0), SELL, 1128, 6);
    want_implied(TAKER, spread(2), BUY, 4, 127, 0, MAKER_A, front(2), SELL, 1227, 6, MAKER_B, back(2), BUY, 1100, 6);
    want_implied(TAKER, front(4), BUY, 4, 1000, 0, MAKER_A, spread(4), SELL, -128, 6, MAKER_B, back(4), SELL, 1128, 6);
    want_implied(TAKER, front(6), SELL, 4, 1255, 0, MAKER_A, spread(6), BUY, 127, 6, MAKER_B, back(6), BUY, 1128, 6);
    want_implied(TAKER, back(8), BUY, 4, 1000, 0, MAKER_A, front(8), SELL, 1100, 6, MAKER_B, spread(8), BUY, 100, 6);
    want_implied(TAKER, back(10), SELL, 4, 1255, 0, MAKER_A, front(10), BUY, 1200, 6, MAKER_B, spread(10), SELL, -55,
                 6);

    wait_sent();
    finish_check("implied_band_edges");
    for (int view = 0; view < 2; view++) begin
      model_view = view;
      check_implied_fills("implied_band_edges");
      check(count_reports(RPT_CANCELLED, C_IOC) == 6,
            $sformatf("%0d IOC cancels beyond the band, expected 6", count_reports(RPT_CANCELLED, C_IOC)));
      for (int r = 0; r < 12; r++) begin
        int band_edge = (r / 2) % 2 == 0 ? 0 : 255;
        if (r % 2 == 0)
          check(exists_seen(target[r], liquidity[r], band_edge) > 0,
                $sformatf("relation %0d: implied top at level %0d published", r, band_edge));
        else
          check(exists_seen(target[r], liquidity[r]) == 0,
                $sformatf("relation %0d: no implied top beyond the band (%0d seen)", r,
                          exists_seen(target[r], liquidity[r])));
      end
    end
  endtask

  // ==========================================================================
  // FOK over implied liquidity
  // ==========================================================================

  // Implied asks of 20 at 1,103 are better than every real ask, and the FOK
  // orders ignore them
  task implied_fok();
    relation_tables(4);
    start_relations();
    for (int r = 0; r < 3; r++) begin
      void'(place(MAKER_A, spread(r), SELL, 3, 20));
      void'(place(MAKER_B, back(r), SELL, 1100, 20));
    end
    void'(place(MAKER_C, front(0), SELL, 1105, 10));
    void'(place(MAKER_C, front(1), SELL, 1104, 5));
    void'(place(TAKER, front(0), BUY, 1105, 10, TIF_FOK));
    void'(place(TAKER, front(1), BUY, 1105, 10, TIF_FOK));
    void'(place(TAKER, front(2), BUY, 1105, 10, TIF_FOK));

    // Implied S ask of 10 and no real one
    void'(place(MAKER_A, front(3), SELL, 1110, 20));
    void'(place(MAKER_B, back(3), BUY, 1100, 20));
    void'(place(TAKER, spread(3), BUY, 12, 5, TIF_FOK));

    wait_sent();
    finish_check("implied_fok");
    for (int view = 0; view < 2; view++) begin
      model_view = view;
      check_implied_fills("implied_fok");
      check(count_reports(RPT_CANCELLED, C_FOK) == 3,
            $sformatf("%0d FOK cancels, expected 3", count_reports(RPT_CANCELLED, C_FOK)));
      check(quantity_filled(TAKER) == 10, $sformatf("FOK filled %0d from real asks, expected 10",
                                                    quantity_filled(TAKER)));
    end
  endtask

  // ==========================================================================
  // Post-only against implied liquidity
  // ==========================================================================

  task implied_post_only();
    logic [47:0] resting;
    logic [25:0] id;
    relation_tables(2);
    start_relations();

    // Implied F ask at 1,103 and no real ask
    void'(place(MAKER_A, spread(0), SELL, 3, 10));
    void'(place(MAKER_B, back(0), SELL, 1100, 10));
    void'(place(TAKER, front(0), BUY, 1103, 5, TIF_REST, 0, 1));
    void'(place(TAKER, front(0), BUY, 1104, 5, TIF_REST, 0, 1));
    resting = place(TAKER, front(0), BUY, 1102, 5, TIF_REST, 0, 1);
    id = traffic.last_order_id();
    traffic.send(traffic.replace(TAKER, id, front(0), 1103, 5, STP_NONE, 1), TAKER / 256);

    // Implied S ask at 10
    void'(place(MAKER_A, front(1), SELL, 1110, 10));
    void'(place(MAKER_B, back(1), BUY, 1100, 10));
    void'(place(TAKER, spread(1), BUY, 10, 5, TIF_REST, 0, 1));

    wait_sent();
    finish_check("implied_post_only");
    for (int view = 0; view < 2; view++) begin
      model_view = view;
      check_implied_fills("implied_post_only");
      check(count_reports(RPT_REJECT, R_POST_ONLY) == 4,
            $sformatf("%0d POST_ONLY rejects, expected 4", count_reports(RPT_REJECT, R_POST_ONLY)));
      expect_rests(resting, "post-only bid one tick below the implied ask");
    end
  endtask

  // Replaces that keep their place through an implied cross. The F ask of
  // 1,010 rests below the implied F bid of 1,055 (case I5). A post-only
  // replace whose price reaches the implied opposite best is rejected, one
  // that keeps its place included, and only a replace that moves sweeps.
  task implied_post_only_cross();
    logic [47:0] post_only, plain;
    logic [25:0] id;
    relation_tables(1, 0);
    start_relations();
    void'(place(MAKER_A, front(0), SELL, 1010, 10));
    id = traffic.last_order_id();
    void'(place(MAKER_B, back(0), BUY, 1050, 10));
    void'(place(TAKER, spread(0), BUY, 5, 7));
    post_only = sent(traffic.replace(MAKER_A, id, front(0), 1010, 8, STP_NONE, 1), MAKER_A / 256);
    plain = sent(traffic.replace(MAKER_A, id, front(0), 1010, 6), MAKER_A / 256);
    wait_sent();
    finish_check("implied_post_only_cross");
    for (int view = 0; view < 2; view++) begin
      model_view = view;
      check(count_reports(RPT_REJECT, R_POST_ONLY, seq_at(post_only)) == 1,
            "post-only replace in place through the implied bid rejected");
      check(count_reports(RPT_REPLACED, 0, seq_at(plain)) == 1 && count_reports(RPT_FILL, 0, seq_at(plain)) == 0,
            "plain replace in place through the implied bid replaced without a fill");
    end
  endtask

  // ==========================================================================
  // Market, IOC and crossing replace
  // ==========================================================================

  task implied_order_types();
    logic [25:0] id;
    logic [47:0] below_ask;
    relation_tables(5);
    start_relations();
    for (int r = 0; r < 3; r++) begin
      void'(place(MAKER_A, spread(r), SELL, 3, 10));
      void'(place(MAKER_B, back(r), SELL, 1100, 10));
    end

    // Market buy, a limit one tick short, IOC buy, replace that crosses
    void'(place(TAKER, front(0), BUY, 0, 4, TIF_REST, 1));
    want_implied(TAKER, front(0), BUY, 4, 1103, 0, MAKER_A, spread(0), SELL, 3, 6, MAKER_B, back(0), SELL, 1100, 6);
    below_ask = place(TAKER, front(0), BUY, 1102, 3);
    void'(place(TAKER, front(1), BUY, 1103, 15, TIF_IOC));
    want_implied(TAKER, front(1), BUY, 10, 1103, 5, MAKER_A, spread(1), SELL, 3, 0, MAKER_B, back(1), SELL, 1100, 0);
    void'(place(TAKER, front(2), BUY, 1090, 8));
    id = traffic.last_order_id();
    traffic.send(traffic.replace(TAKER, id, front(2), 1103, 8), TAKER / 256);
    want_implied(TAKER, front(2), BUY, 8, 1103, 0, MAKER_A, spread(2), SELL, 3, 2, MAKER_B, back(2), SELL, 1100, 2);

    // Market sell of the spread on S bid 5, IOC sell of the back leg on K bid 1,100
    void'(place(MAKER_A, front(3), BUY, 1100, 10));
    void'(place(MAKER_B, back(3), SELL, 1095, 10));
    void'(place(TAKER, spread(3), SELL, 0, 6, TIF_REST, 1));
    want_implied(TAKER, spread(3), SELL, 6, 5, 0, MAKER_A, front(3), BUY, 1100, 4, MAKER_B, back(3), SELL, 1095, 4);
    void'(place(MAKER_A, front(4), BUY, 1080, 10));
    void'(place(MAKER_B, spread(4), SELL, -20, 10));
    void'(place(TAKER, back(4), SELL, 1100, 3, TIF_IOC));
    want_implied(TAKER, back(4), SELL, 3, 1100, 0, MAKER_A, front(4), BUY, 1080, 7, MAKER_B, spread(4), SELL, -20, 7);

    wait_sent();
    finish_check("implied_order_types");
    for (int view = 0; view < 2; view++) begin
      model_view = view;
      check_implied_fills("implied_order_types");
      check(count_reports(RPT_CANCELLED, C_IOC) == 1, "IOC remainder of 5 cancelled");
      expect_rests(below_ask, "limit one tick short of the implied ask");
    end
  endtask

  // ==========================================================================
  // Leg halted and reopened
  // ==========================================================================

  task implied_halt_reopen();
    logic [47:0] halt, reopen, rested, halt_all, open_all;
    relation_tables(1);
    start_relations();

    // F ask 1,103, S bid -10 and K bid 1,087 implied
    void'(place(MAKER_A, spread(0), SELL, 3, 10));
    void'(place(MAKER_B, back(0), SELL, 1100, 10));
    void'(place(MAKER_C, front(0), BUY, 1090, 7));

    // K halted: the relation stops, so the F bid at 1,103 rests, and a K bid
    // that crosses waits for the reopen
    halt = phase_change(back(0), PHASE_HALTED);
    rested = place(TAKER, front(0), BUY, 1103, 5);
    void'(place(OTHER, back(0), BUY, 1100, 4));

    // The uncross fills 4 at 1,100, then the relation starts from the books
    // as they are: F bid 1,103 crosses the implied F ask of 1,103
    reopen = phase_change(back(0), PHASE_OPEN);
    void'(place(OTHER, spread(0), SELL, 3, 2));
    want_implied(OTHER, spread(0), SELL, 2, 3, 0, TAKER, front(0), BUY, 1103, 3, MAKER_B, back(0), SELL, 1100, 4);

    // Every instrument halted and reopened by the walk
    halt_all = phase_change(0, PHASE_HALTED, 1);
    open_all = phase_change(0, PHASE_OPEN, 1);

    wait_sent();
    finish_check("implied_halt_reopen");
    for (int view = 0; view < 2; view++) begin
      logic [255:0] updates[$];
      int auctions;
      model_view = view;
      check_implied_fills("implied_halt_reopen");
      expect_tops(seq_at(halt), '{top(front(0), SELL, -1), top(back(0), BUY, -1), top(spread(0), BUY, -1)},
                  "leg halted");
      expect_rests(rested, "F bid at the implied ask while K is halted");
      expect_tops(seq_at(reopen), '{top(front(0), SELL, 103, 6), top(back(0), BUY, 100, 5),
                                    top(spread(0), BUY, 131, 5)}, "leg reopened");
      view_updates(updates);
      auctions = 0;
      foreach (updates[i]) begin
        md_t update = updates[i];
        if (update.kind == MD_AUCTION && update.global_seq == seq_at(reopen) && update.instrument == back(0) &&
            $signed(update.price) == 1100 && update.quantity == 4)
          auctions++;
      end
      check(auctions == 1, "K uncrosses 4 at 1,100 on its reopen");
      expect_tops(seq_at(halt_all), '{top(front(0), SELL, -1), top(back(0), BUY, -1), top(spread(0), BUY, -1)},
                  "all halted");
      expect_tops(seq_at(open_all), '{top(front(0), SELL, 103, 4), top(back(0), BUY, 100, 3),
                                      top(spread(0), BUY, 131, 3)}, "all reopened");
    end
  endtask

  // ==========================================================================
  // Mass cancel and kill over related books
  // ==========================================================================

  task implied_mass_kill();
    int mass_owner = 1 * 256 + 3;
    int victim = 2 * 256 + 3;
    logic [47:0] mass, kill;
    msg_t msg;
    relation_tables(2);
    start_relations();

    void'(place(mass_owner, spread(0), SELL, 3, 10));
    void'(place(mass_owner, back(0), SELL, 1100, 10));
    void'(place(MAKER_A, spread(0), SELL, 4, 5));
    void'(place(MAKER_B, back(0), SELL, 1101, 7));
    void'(place(MAKER_C, front(0), BUY, 1090, 6));
    void'(place(victim, front(0), BUY, 1091, 2));
    void'(place(victim, front(1), BUY, 1090, 6));
    void'(place(victim, spread(1), SELL, -10, 6));
    void'(place(MAKER_B, back(1), BUY, 1080, 9));
    void'(place(MAKER_C, front(1), BUY, 1085, 4));
    void'(place(MAKER_A, spread(1), SELL, -8, 2));

    msg = traffic.mass_cancel(mass_owner, 0, mass_owner);
    traffic.send(msg, mass_owner / 256);
    mass = msg.client_id;
    msg = traffic.control(2 * 256, ACTION_KILL, 0, 0, 0, victim);
    traffic.send(msg, 2);
    kill = msg.client_id;

    wait_sent();
    finish_check("implied_mass_kill");
    for (int view = 0; view < 2; view++) begin
      int mass_cancels, kill_cancels;
      model_view = view;
      mass_cancels = count_reports(RPT_CANCELLED, C_MASS, seq_at(mass));
      kill_cancels = count_reports(RPT_CANCELLED, C_KILL, seq_at(kill));
      expect_tops_last(seq_at(mass), "mass cancel");
      expect_tops_last(seq_at(kill), "kill");
      expect_tops(seq_at(mass), '{top(front(0), SELL, 105, 5), top(back(0), BUY, 87, 2),
                                  top(spread(0), BUY, 118, 2)}, "mass cancel");
      expect_tops(seq_at(kill), '{top(back(0), BUY, 86, 5), top(spread(0), BUY, 117, 6), top(back(1), BUY, 93, 2)},
                  "kill");
      check(mass_cancels == 2 && kill_cancels == 3,
            $sformatf("mass cancel took %0d and kill %0d orders", mass_cancels, kill_cancels));
    end
  endtask

  // ==========================================================================
  // Table writes
  // ==========================================================================

  // Outrights 40 to 47 HALTED, 48 OPEN, 49 unconfigured, 60 on lane 1, and
  // 50 to 52 as plain entries that later become spreads
  task implied_table();
    table_entry_t value;
    int no_links[$];
    env.standard_tables();
    for (int i = 40; i < 48; i++) env.config_.add_instrument(i, 0, i, LEG_BASE, LEG_BASE + 128, PHASE_HALTED);
    env.config_.instr_configured[49] = 0;
    for (int i = 50; i < 53; i++) env.config_.add_instrument(i, 0, i, SPREAD_BASE, 0, PHASE_HALTED);
    env.config_.add_instrument(60, 1, 0, LEG_BASE, LEG_BASE + 128, PHASE_HALTED);
    begin_test(60, 8, 64, 0);
    env.live_book = traffic.shadow_book;
    traffic.gap_max_ns = 20;

    table_write(50, spread_value(50, 40, 41), TBL_RUNNING, "running");
    stop_engine();

    // New spreads, refused in rule order, then accepted
    table_write(50, spread_value(50, 40, 40), TBL_LEGS, "equal legs");
    table_write(50, spread_value(50, 50, 41), TBL_LEGS, "leg is the spread");
    table_write(50, spread_value(50, 40, 49), TBL_LEGS, "leg not configured");
    table_write(50, spread_value(50, 40, 60), TBL_LEGS, "leg on another lane");
    table_write(50, spread_value(50, 40, 48), TBL_OPEN, "leg OPEN");
    table_write(50, spread_value(50, 40, 41, PHASE_OPEN), TBL_OPEN, "spread written OPEN");
    table_write(50, spread_value(50, 40, 41), TBL_OK, "first spread");
    table_write(51, spread_value(51, 50, 42), TBL_LEGS, "leg is a spread");
    table_write(51, spread_value(51, 41, 40), TBL_SAME_LEGS, "same legs reversed");
    table_write(51, spread_value(51, 40, 41), TBL_SAME_LEGS, "same legs");
    table_write(51, spread_value(51, 40, 42), TBL_OK, "second spread of 40");
    table_write(52, spread_value(52, 40, 48), TBL_OPEN, "OPEN before LEG_FULL");
    table_write(52, spread_value(52, 40, 43), TBL_LEG_FULL, "third spread of 40");
    table_write(52, spread_value(52, 43, 40), TBL_LEG_FULL, "third spread of 40 as back leg");
    expect_links(40, '{50, 51}, "leg of two spreads");
    expect_links(41, '{50}, "leg of one spread");
    expect_links(50, '{40, 41}, "spread");

    // Entries in a relation keep everything but the reference price
    value = env.config_.entry(40);
    value.base = LEG_BASE + 1;
    table_write(40, value, TBL_LOCKED, "leg base");
    value = env.config_.entry(40);
    value.phase = PHASE_CLOSED;
    table_write(40, value, TBL_LOCKED, "leg phase");
    value = env.config_.entry(40);
    value.local_index = 55;
    table_write(40, value, TBL_LOCKED, "leg local index");
    value = env.config_.entry(40);
    value.configured = 0;
    table_write(40, value, TBL_LOCKED, "leg unconfigured");
    value = spread_value(40, 43, 44);
    value.base = LEG_BASE;
    table_write(40, value, TBL_LOCKED, "leg made a spread");
    table_write(50, spread_value(50, 40, 43), TBL_LOCKED, "spread legs");
    table_write(50, spread_value(50, 40, 41, PHASE_HALTED, SPREAD_BASE + 1), TBL_LOCKED, "spread base");
    table_write(50, spread_value(50, 40, 41, PHASE_CLOSED), TBL_LOCKED, "spread phase");
    table_write(50, spread_value(50, 40, 41, PHASE_HALTED, SPREAD_BASE, 1), TBL_LOCKED, "spread lane");
    value = env.config_.entry(40);
    value.reference = LEG_BASE + 100;
    table_write(40, value, TBL_OK, "leg reference");
    value = spread_value(50, 40, 41);
    value.reference = 5;
    table_write(50, value, TBL_OK, "spread reference");

    // Removal refused while a leg or the spread is OPEN
    run_engine();
    void'(phase_change(41, PHASE_OPEN));
    stop_engine();
    value = spread_value(50, 40, 41);
    value.configured = 0;
    table_write(50, value, TBL_OPEN, "removal with a leg OPEN");
    value = spread_value(50, 40, 41);
    value.kind = KIND_OUTRIGHT;
    table_write(50, value, TBL_OPEN, "removal by kind with a leg OPEN");
    run_engine();
    void'(phase_change(41, PHASE_HALTED));
    void'(phase_change(50, PHASE_OPEN));
    stop_engine();
    value = spread_value(50, 40, 41, PHASE_OPEN);
    value.configured = 0;
    table_write(50, value, TBL_OPEN, "removal of an OPEN spread");

    // Removal after a halt, by the configured flag and by kind
    run_engine();
    void'(phase_change(50, PHASE_HALTED));
    stop_engine();
    value = spread_value(50, 40, 41);
    value.configured = 0;
    table_write(50, value, TBL_OK, "removal");
    expect_links(40, '{51}, "leg after one removal");
    expect_links(41, no_links, "leg after its removal");
    value = spread_value(51, 40, 42);
    value.kind = KIND_OUTRIGHT;
    table_write(51, value, TBL_OK, "removal by kind");
    expect_links(40, no_links, "leg after both removals");
    value = env.config_.entry(40);
    value.base = LEG_BASE + 1;
    table_write(40, value, TBL_OK, "base of a former leg");
    run_engine();
    finish_check("implied_table");
  endtask

  // Full size: a chain of 31 spreads over 32 outrights holds 63 relation
  // slots of lane 0, one more spread between held legs fills the 64th
  task implied_table_slots();
    int outright[34];
    int chain[33];
    env.standard_tables();
    foreach (outright[j]) begin
      outright[j] = 200 + j;
      env.config_.add_instrument(outright[j], 0, 16 + j, LEG_BASE, LEG_BASE + 128, PHASE_HALTED);
    end
    foreach (chain[j]) begin
      chain[j] = 300 + j;
      env.config_.add_instrument(chain[j], 0, 60 + j, SPREAD_BASE, 0, PHASE_HALTED);
    end
    env.config_.add_instrument(400, 1, 100, LEG_BASE, LEG_BASE + 128, PHASE_HALTED);
    env.config_.add_instrument(401, 1, 101, LEG_BASE, LEG_BASE + 128, PHASE_HALTED);
    env.config_.add_instrument(402, 1, 102, SPREAD_BASE, 0, PHASE_HALTED);
    begin_test(60, 8, 64, 0);
    env.live_book = traffic.shadow_book;
    stop_engine();

    for (int j = 0; j < 31; j++) begin
      table_entry_t value = spread_value(chain[j], outright[j], outright[j + 1]);
      value.local_index = 60 + j;
      table_write(chain[j], value, TBL_OK, $sformatf("chain spread %0d", j));
    end
    begin
      table_entry_t closing = spread_value(chain[31], outright[0], outright[31]);
      table_entry_t beyond = spread_value(chain[32], outright[32], outright[33]);
      table_entry_t other_lane = spread_value(402, 400, 401, PHASE_HALTED, SPREAD_BASE, 1);
      table_entry_t removal;
      closing.local_index = 91;
      beyond.local_index = 92;
      other_lane.local_index = 102;
      table_write(chain[31], closing, TBL_OK, "64th slot");
      table_write(chain[32], beyond, TBL_SLOTS, "65th to 67th slots");
      table_write(402, other_lane, TBL_OK, "spread on lane 1");

      // Removals return the slots of the spread and of a leg left alone
      removal = closing;
      removal.configured = 0;
      table_write(chain[31], removal, TBL_OK, "removal of the closing spread");
      table_write(chain[32], beyond, TBL_SLOTS, "66 slots");
      removal = spread_value(chain[30], outright[30], outright[31]);
      removal.local_index = 90;
      removal.configured = 0;
      table_write(chain[30], removal, TBL_OK, "removal of the last chain spread");
      table_write(chain[32], beyond, TBL_OK, "64 slots again");
    end
    run_engine();
    finish_check("implied_table_slots");
  endtask

  // ==========================================================================
  // Design review cases
  // ==========================================================================

  // Cycle in which a message entered its port
  function longint entry_cycle(logic [47:0] client_id);
    foreach (env.ports[p]) foreach (env.ports[p].log[i])
      if (env.ports[p].log[i].msg.client_id == client_id) return env.ports[p].log[i].cycle;
    return -1;
  endfunction

  // Message n is an F buy at a new best bid, n+1 a K sell at a new best ask,
  // neither crossing. n must publish S bid F_new - K_old and n+1 the next
  // one, back to back, with a stall between and with the outputs held.
  task implied_review_i1();
    logic [255:0] reports[3][$];
    logic [255:0] updates[3][$];
    longint start_tod;
    relation_tables(1);
    env.config_.hold_window = 60;
    start_tod = now_ns() + 1000;
    for (int run = 0; run < 3; run++) begin
      logic [47:0] first, second;
      longint spacing;
      env.sys.tod_offset = start_tod - ((env.sys.cycle + 1) * 5) / 3;
      env.reset_engine();
      env.report_monitor.ready_percent = 100;
      env.md_monitor.ready_percent = 100;
      env.configure();
      traffic.restart(start_tod + 20000, seed, seed ^ 64'(run));
      traffic.gap_max_ns = 20;
      void'(phase_change(0, PHASE_OPEN, 1));
      void'(place(MAKER_A, front(0), BUY, 1090, 10));
      void'(place(MAKER_A, front(0), SELL, 1120, 10));
      void'(place(MAKER_B, back(0), BUY, 1080, 10));
      void'(place(MAKER_B, back(0), SELL, 1110, 10));
      wait_sent();
      env.wait_cycles(300);

      if (run == 2) begin
        env.report_monitor.ready_percent = 0;
        env.md_monitor.ready_percent = 0;
      end

      // The pair's timestamps lie behind the time of day by now, so both
      // arrive at once and leave the sequencer in consecutive release slots
      traffic.gap_max_ns = 1;
      first = place(MAKER_A, front(0), BUY, 1095, 7);
      if (run == 1) traffic.clock_ns += 5000;
      second = place(MAKER_B, back(0), SELL, 1105, 6);
      wait_sent();
      env.wait_cycles(run == 2 ? 600 : 100);
      env.report_monitor.ready_percent = 100;
      env.md_monitor.ready_percent = 100;
      finish_check($sformatf("implied_review_i1 run %0d", run));
      spacing = entry_cycle(second) - entry_cycle(first);
      $display("implied_review_i1 run %0d: the pair entered its ports %0d cycles apart", run, spacing);
      if (run == 1) expect_true(spacing >= 1000, "stall between the pair");
      else expect_true(spacing >= 0 && spacing <= 2, "pair back to back");
      for (int view = 0; view < 2; view++) begin
        model_view = view;
        expect_tops(seq_at(first), '{top(spread(0), BUY, 113, 7)}, $sformatf("run %0d, F bid 1,095", run));
        expect_tops(seq_at(second), '{top(spread(0), BUY, 118, 6)}, $sformatf("run %0d, K ask 1,105", run));
      end
      reports[run] = env.report_monitor.beats;
      updates[run] = env.md_monitor.beats;
    end
    for (int run = 1; run < 3; run++) begin
      expect_true(reports[run] == reports[0], $sformatf("run %0d reports equal run 0", run));
      expect_true(updates[run] == updates[0], $sformatf("run %0d market data equal run 0", run));
    end
  endtask

  // F's best bid empties by a cancel while F has no spread. S = F - K is then
  // written, and the activating barrier must read F's new best total. The
  // spread is later removed, refused while OPEN and accepted after a halt.
  task implied_review_i2();
    logic [47:0] open_spread, halted;
    logic [25:0] id;
    table_entry_t value;
    int no_links[$];
    env.standard_tables();
    env.config_.add_instrument(front(0), 0, front(0), LEG_BASE, LEG_BASE + 128, PHASE_OPEN);
    env.config_.add_instrument(back(0), 0, back(0), LEG_BASE, LEG_BASE + 128, PHASE_OPEN);
    env.config_.instr_configured[spread(0)] = 0;
    begin_test(60, 8, 64, 0);
    env.live_book = traffic.shadow_book;
    traffic.gap_max_ns = 20;

    // F bids of 10 at 1,100 and 3 at 1,095, the first cancelled
    void'(place(MAKER_A, front(0), BUY, 1100, 10));
    id = traffic.last_order_id();
    void'(place(MAKER_A, front(0), BUY, 1095, 3));
    traffic.send(traffic.cancel(MAKER_A, id, front(0)), MAKER_A / 256);
    void'(place(MAKER_B, back(0), SELL, 1102, 8));
    void'(place(MAKER_A, front(0), SELL, 1110, 4));
    void'(place(MAKER_B, back(0), BUY, 1090, 9));
    void'(phase_change(front(0), PHASE_HALTED));
    void'(phase_change(back(0), PHASE_HALTED));
    stop_engine();

    value = spread_value(spread(0), front(0), back(0));
    table_write(spread(0), value, TBL_OK, "spread written");
    run_engine();

    // S bid -7 of min(3, 8) and S ask 20 of min(4, 9)
    void'(phase_change(front(0), PHASE_OPEN));
    void'(phase_change(back(0), PHASE_OPEN));
    open_spread = phase_change(spread(0), PHASE_OPEN);
    void'(place(TAKER, spread(0), SELL, -7, 5, TIF_IOC));
    want_implied(TAKER, spread(0), SELL, 3, -7, 2, MAKER_A, front(0), BUY, 1095, 0, MAKER_B, back(0), SELL, 1102, 5);
    void'(place(MAKER_C, spread(0), SELL, 25, 2));
    stop_engine();

    value.phase = PHASE_OPEN;
    value.configured = 0;
    table_write(spread(0), value, TBL_OPEN, "removal while OPEN");

    // The spread's halt ends the relation, the legs' halts allow the removal
    run_engine();
    halted = phase_change(spread(0), PHASE_HALTED);
    void'(phase_change(front(0), PHASE_HALTED));
    void'(phase_change(back(0), PHASE_HALTED));
    stop_engine();
    value.phase = PHASE_HALTED;
    table_write(spread(0), value, TBL_OK, "removal after the halt");
    expect_links(front(0), no_links, "front after removal");
    expect_links(back(0), no_links, "back after removal");
    run_engine();

    finish_check("implied_review_i2");
    for (int view = 0; view < 2; view++) begin
      model_view = view;
      check_implied_fills("implied_review_i2");
      expect_tops(seq_at(open_spread), '{top(spread(0), BUY, 121, 3), top(spread(0), SELL, 148, 4)}, "activation");
      expect_tops(seq_at(halted), '{top(front(0), SELL, -1), top(spread(0), SELL, -1)}, "spread halted");
    end
  endtask

  // F ask 1,010 and K bid 1,050 imply an S ask of -40, outside S's band of 0
  // to 255, so an S buy at 5 rests and implies an F bid of 1,055 through F's
  // real ask and a K ask of 1,005. An F sell at 1,050 then trades through.
  task implied_review_i5();
    logic [47:0] rested;
    relation_tables(1, 0);
    start_relations();
    void'(place(MAKER_A, front(0), SELL, 1010, 10));
    void'(place(MAKER_B, back(0), BUY, 1050, 10));
    rested = place(TAKER, spread(0), BUY, 5, 7);
    void'(place(MAKER_C, front(0), SELL, 1050, 3));
    want_implied(MAKER_C, front(0), SELL, 3, 1055, 0, TAKER, spread(0), BUY, 5, 4, MAKER_B, back(0), BUY, 1050, 7);
    wait_sent();
    finish_check("implied_review_i5");
    for (int view = 0; view < 2; view++) begin
      logic [255:0] updates[$];
      int beats = 0;
      model_view = view;
      check_implied_fills("implied_review_i5");
      expect_rests(rested, "S buy at 5");
      expect_tops(seq_at(rested), '{top(front(0), BUY, 55, 7), top(back(0), SELL, 5, 7)}, "S buy at 5");
      view_updates(updates);
      foreach (updates[i]) if (updates[i][127:64] == seq_at(rested) && int'(updates[i][131:128]) == MD_IMPLIED) beats++;
      check(beats == 1, $sformatf("two tops in %0d beats", beats));
    end
  endtask

  // ==========================================================================
  // Continuous matching on the strip table
  // ==========================================================================

  task open_strip();
    traffic.send(traffic.control(0, ACTION_PHASE, 0, 1, PHASE_OPEN), 0);
  endtask

  task implied_random();
    int messages = 2000;
    int ready = 80;
    int phases = 0;
    void'($value$plusargs("MESSAGES=%d", messages));
    void'($value$plusargs("READY=%d", ready));
    env.strip_tables();
    begin_test(300, 8, 64, 0);
    traffic.spread_mix = 1;
    if (traffic.phase_percent == 0) traffic.phase_percent = 2;
    traffic.skew_max_ns = 150;
    env.report_monitor.ready_percent = ready;
    env.md_monitor.ready_percent = ready;
    env.dram.aw_ready_percent = 80;
    env.dram.w_ready_percent = 85;
    env.dram.b_delay_max = 30;
    open_strip();
    for (int i = 0; i < messages; i++) begin
      traffic.random_message();
      if (i % 64 == 63) traffic.heartbeats_all();
      if (i % 256 == 255) wait_sent();
    end
    traffic.heartbeats_all();
    wait_sent();
    finish_check("implied_random");
    foreach (env.book.updates[i]) if (env.book.updates[i].kind == MD_PHASE) phases++;
    $display("implied_random: %0d implied fills at the port, %0d in the model, %0d fills in all, %0d phase updates",
             implied_fills_seen(), env.book.implied_fill_count, env.book.fill_count, phases);
    expect_true(crossed_seen() == 0, "no real book crossed in OPEN at the market-data port");
    expect_true(env.book.implied_fill_count > messages / 200, "implied fills in the stream");
    expect_true(implied_fills_seen() == env.book.implied_fill_count, "implied fills at the report port");
    expect_true(env.book.fill_count > messages / 50, "fills present");
    expect_true(phases > 64, "phase changes during the stream");
  endtask

  // ==========================================================================
  // Replay of a spread stream
  // ==========================================================================

  task spread_stream(int messages, int ready, int aw_ready, int b_delay, bit [63:0] timing_seed, longint start_tod,
                     ref logic [255:0] reports[$], ref logic [255:0] updates[$], ref logic [255:0] records[$]);
    env.sys.tod_offset = start_tod - ((env.sys.cycle + 1) * 5) / 3;
    env.reset_engine();
    env.report_monitor.ready_percent = ready;
    env.md_monitor.ready_percent = ready;
    env.dram.aw_ready_percent = aw_ready;
    env.dram.w_ready_percent = aw_ready;
    env.dram.b_delay_max = b_delay;
    env.configure();
    traffic.restart(start_tod + 20000, seed, timing_seed);
    traffic.spread_mix = 1;
    traffic.phase_percent = 2;
    traffic.skew_max_ns = 250;
    open_strip();
    for (int i = 0; i < messages; i++) begin
      traffic.random_message();
      if (i % 64 == 63) traffic.heartbeats_all(traffic.timing.range(0, 200));
      if (i % 256 == 255) wait_sent();
    end
    traffic.heartbeats_all();
    wait_sent();
    finish_check("implied_replay run");
    reports = env.report_monitor.beats;
    updates = env.md_monitor.beats;
    env.journal.stream(records);
  endtask

  task implied_replay();
    logic [255:0] reports[2][$];
    logic [255:0] updates[2][$];
    logic [255:0] records[2][$];
    int messages = 1500;
    int tops = 0;
    longint start_tod;
    void'($value$plusargs("MESSAGES=%d", messages));
    env.config_.hold_window = 400;
    env.strip_tables();
    start_tod = now_ns() + 1000;
    spread_stream(messages, 100, 100, 0, seed ^ 1, start_tod, reports[0], updates[0], records[0]);
    spread_stream(messages, 55, 60, 40, seed ^ 2, start_tod, reports[1], updates[1], records[1]);
    for (int i = 0; i < updates[0].size(); i++) if (int'(updates[0][i][131:128]) == MD_IMPLIED) tops++;
    expect_true(tops > 0, $sformatf("implied top updates in the stream (%0d)", tops));
    expect_true(reports[0].size() > 0 && reports[0] == reports[1],
                $sformatf("report streams identical (%0d, %0d beats)", reports[0].size(), reports[1].size()));
    expect_true(updates[0].size() > 0 && updates[0] == updates[1],
                $sformatf("market-data streams identical (%0d, %0d beats)", updates[0].size(), updates[1].size()));
    expect_true(records[0].size() > 0 && records[0] == records[1],
                $sformatf("journal streams identical (%0d, %0d records)", records[0].size(), records[1].size()));
  endtask

  // --------------------------------------------------------------------------
  // Dispatch
  // --------------------------------------------------------------------------
  virtual task run(string name);
    case (name)
      "implied_in_out":           implied_in_out();
      "implied_priority":         implied_priority();
      "implied_strip":            implied_strip();
      "implied_stp":              implied_stp();
      "implied_source_levels":    implied_source_levels();
      "implied_source_stp":       implied_source_stp();
      "implied_stp_heads":        implied_stp_heads();
      "implied_source_alternate": implied_source_alternate();
      "implied_fill_counter":     implied_fill_counter();
      "implied_iceberg":          implied_iceberg();
      "implied_band_edges":       implied_band_edges();
      "implied_fok":              implied_fok();
      "implied_post_only":        implied_post_only();
      "implied_post_only_cross":  implied_post_only_cross();
      "implied_order_types":      implied_order_types();
      "implied_halt_reopen":      implied_halt_reopen();
      "implied_mass_kill":        implied_mass_kill();
      "implied_table":            implied_table();
      "implied_table_slots":      implied_table_slots();
      "implied_review_i1":        implied_review_i1();
      "implied_review_i2":        implied_review_i2();
      "implied_review_i5":        implied_review_i5();
      "implied_random":           implied_random();
      "implied_replay":           implied_replay();
      default:                    super.run(name);
    endcase
  endtask
endclass
