// ============================================================================
// hsm_tb_traffic.svh : gateway stimulus with a shadow book for order IDs
// ============================================================================

class hsm_tb_traffic;
  hsm_tb_env env;
  hsm_tb_config config_;
  hsm_tb_random random;
  hsm_tb_random timing;
  hsm_tb_sequencer_model shadow_sequencer;
  hsm_tb_book_model shadow_book;

  longint clock_ns;
  longint last_arrival[PORTS];
  longint client_tag;
  int sessions_per_port = 8;
  int instruments       = 64;

  // Knobs
  int gap_max_ns        = 12;
  int skew_max_ns       = 0;
  int beyond_percent    = 0;
  int beyond_extra_ns   = 0;
  int cross_percent     = 20;
  int heartbeat_percent = 5;
  int bad_percent       = 2;
  int cancel_percent    = 15;
  int replace_percent   = 10;
  int mass_percent      = 1;
  int control_percent   = 1;
  int quantity_max      = 200;
  int ioc_percent       = 10;
  int fok_percent       = 6;
  int market_percent    = 3;
  int post_only_percent = 6;
  int phase_percent     = 0;
  bit spread_mix        = 0;
  int messages_sent;
  int relation_legs[$];
  int relation_spreads[$];
  bit relations_found;

  function new(hsm_tb_env env, bit [63:0] stream_seed, bit [63:0] timing_seed);
    this.env = env;
    config_ = env.config_;
    random = new(stream_seed);
    timing = new(timing_seed);
    shadow_sequencer = new(config_);
    shadow_book = new(config_);
    shadow_book.check_invariants = 0;
    client_tag = 64'h1000;
    void'($value$plusargs("PHASE_PERCENT=%d", phase_percent));
  endfunction

  // Restart the stream at the current time of day
  function void restart(longint start_ns, bit [63:0] stream_seed, bit [63:0] timing_seed,
                        longint client_start = 64'h1000);
    random = new(stream_seed);
    timing = new(timing_seed);
    clock_ns = start_ns;
    foreach (last_arrival[p]) last_arrival[p] = 0;
    shadow_sequencer.reset();
    shadow_book.reset();
    client_tag = client_start;
    messages_sent = 0;
    relations_found = 0;
  endfunction

  function msg_t blank(int session, int kind);
    msg_t msg = '0;
    msg.kind      = 4'(kind);
    msg.session   = 12'(session);
    msg.client_id = 48'(client_tag++);
    return msg;
  endfunction

  // Timestamp, arrival and shadow processing of one message
  function void send(msg_t msg, int port, int skew_ns = -1, bit keep_timestamp = 0, longint arrival_at = -1);
    accepted_t entry;
    longint arrival;
    if (!keep_timestamp) begin
      clock_ns += random.range(1, gap_max_ns);
      msg.timestamp = 64'(clock_ns);
    end
    if (skew_ns < 0) begin
      skew_ns = timing.range(0, skew_max_ns);
      if (timing.chance(beyond_percent)) skew_ns = config_.hold_window + beyond_extra_ns + timing.range(0, 200);
    end
    arrival = arrival_at >= 0 ? arrival_at : longint'(msg.timestamp) + skew_ns;
    if (arrival < last_arrival[port]) arrival = last_arrival[port];
    last_arrival[port] = arrival;
    env.ports[port].schedule(msg, arrival);
    messages_sent++;

    entry.msg  = msg;
    entry.port = port;
    entry.tod  = longint'(msg.timestamp);
    if (shadow_sequencer.ingress(entry)) begin
      queued_t item = shadow_sequencer.queued[$];
      shadow_book.process(msg, item.verdict, item.firm, item.priv_firm, 0, 0);
    end
  endfunction

  // --------------------------------------------------------------------------
  // Message builders
  // --------------------------------------------------------------------------
  function msg_t add(int session, int instrument, bit side, int price, int quantity, int tif = TIF_REST,
                     bit market = 0, bit post_only = 0, int stp = STP_NONE, int display = 0);
    msg_t msg = blank(session, MSG_ADD);
    msg.instrument = 10'(instrument);
    msg.side       = side;
    msg.price      = 32'(price);
    msg.quantity   = 16'(quantity);
    msg.tif        = 2'(tif);
    msg.market     = market;
    msg.post_only  = post_only;
    msg.stp        = 2'(stp);
    msg.display    = 16'(display);
    return msg;
  endfunction

  // Side and quantity mean nothing to a cancel, so they carry filler that a
  // reject must copy back
  function msg_t cancel(int session, logic [25:0] order_id, int instrument = 0);
    msg_t msg = blank(session, MSG_CANCEL);
    msg.order_id   = {6'd0, order_id};
    msg.instrument = 10'(instrument);
    msg.side       = random.chance(50);
    msg.quantity   = 16'(random.next());
    return msg;
  endfunction

  function msg_t replace(int session, logic [25:0] order_id, int instrument, int price, int quantity,
                         int stp = STP_NONE, bit post_only = 0);
    msg_t msg = blank(session, MSG_REPLACE);
    msg.order_id   = {6'd0, order_id};
    msg.instrument = 10'(instrument);
    msg.price      = 32'(price);
    msg.quantity   = 16'(quantity);
    msg.stp        = 2'(stp);
    msg.post_only  = post_only;
    return msg;
  endfunction

  function msg_t mass_cancel(int session, bit by_firm, int target);
    msg_t msg = blank(session, MSG_MASS_CANCEL);
    msg.scope = by_firm;
    msg.order_id = 32'(target);
    return msg;
  endfunction

  function msg_t control(int session, int action, int instrument, bit scope = 0, int new_phase = 0, int price = 0);
    msg_t msg = blank(session, MSG_CONTROL);
    msg.action     = 2'(action);
    msg.instrument = 10'(instrument);
    msg.scope      = scope;
    msg.phase      = 2'(new_phase);
    msg.price      = 32'(price);
    if (action == ACTION_KILL) msg.order_id = 32'(price);
    return msg;
  endfunction

  function msg_t heartbeat(int session);
    return blank(session, MSG_HEARTBEAT);
  endfunction

  // Order ID of the newest order the shadow book acknowledged
  function logic [25:0] last_order_id();
    if (shadow_book.orders.size() == 0) return '0;
    return shadow_book.orders[$].id;
  endfunction

  function int base(int instrument);
    return config_.instr_base[instrument];
  endfunction

  // --------------------------------------------------------------------------
  // Random traffic
  // --------------------------------------------------------------------------
  function hsm_tb_order pick_live_order();
    int count = shadow_book.orders.size();
    for (int attempt = 0; attempt < 8 && count > 0; attempt++) begin
      hsm_tb_order order = shadow_book.orders[count - 1 - random.below(count < 400 ? count : 400)];
      if (order.resting) return order;
    end
    return null;
  endfunction

  function int pick_session(int port);
    return port * 256 + random.below(sessions_per_port);
  endfunction

  function int random_level(int instrument, bit side);
    bit crossing = random.chance(cross_percent);
    int best = shadow_book.best_level(instrument, !side);
    int level;
    if (spread_mix) begin
      int implied = implied_level(instrument, !side);
      if (implied >= 0 && (best < 0 || (side ? implied > best : implied < best))) best = implied;
    end
    if (crossing) begin
      if (best >= 0) level = side ? best - random.range(0, 3) : best + random.range(0, 3);
      else level = side ? 128 - random.range(0, 6) : 128 + random.range(0, 6);
    end else begin
      if (best >= 0) level = side ? best + random.range(1, 12) : best - random.range(1, 12);
      else level = side ? 129 + random.range(0, 10) : 127 - random.range(0, 10);
    end
    if (level < 0) level = 0;
    if (level > 255) level = 255;
    return level;
  endfunction

  function void random_add(int port, int session);
    int instrument = random.below(instruments);
    bit side = random.chance(50);
    int quantity = random.range(1, quantity_max);
    int tif = TIF_REST;
    int roll = random.below(100);
    bit market = random.chance(market_percent);
    bit post_only = 0;
    int display = 0;
    int stp = random.chance(25) ? random.range(1, 3) : STP_NONE;
    msg_t msg;
    if (roll < ioc_percent) tif = TIF_IOC;
    else if (roll < ioc_percent + fok_percent) tif = TIF_FOK;
    if (tif == TIF_REST && !market && random.chance(post_only_percent)) post_only = 1;
    if (post_only) stp = STP_NONE;
    if (tif == TIF_REST && random.chance(6) && quantity > 1) display = random.range(1, quantity - 1);
    msg = add(session, instrument, side, base(instrument) + random_level(instrument, side), quantity, tif, market,
              post_only, stp, display);
    msg.order_id = 32'(random.next());
    send(msg, port);
  endfunction

  function void random_malformed(int port, int session);
    msg_t msg;
    case (random.below(6))
      0: msg = blank(session, random.chance(50) ? 0 : random.range(7, 15));
      1: msg = add(session, random.below(instruments), 0, base(0) + 100, 0);
      2: msg = add(pick_session((port + 1) % PORTS), 0, 0, base(0) + 100, 10);
      3: msg = add(port * 256 + 200, 0, 1, base(0) + 140, 10);
      4: msg = add(session, 1000, 1, 5000, 10);
      default: msg = cancel(session, 26'(random.next()) | 26'h200_0000);
    endcase
    send(msg, port);
  endfunction

  function void random_message();
    int port = random.below(PORTS);
    int session = pick_session(port);
    int roll = random.below(100);
    hsm_tb_order order;
    msg_t msg;

    if (roll < heartbeat_percent) begin
      send(heartbeat(session), port);
      return;
    end
    roll -= heartbeat_percent;
    if (roll < bad_percent) begin
      random_malformed(port, session);
      return;
    end
    roll -= bad_percent;
    if (roll < cancel_percent) begin
      order = pick_live_order();
      if (order == null || random.chance(5)) begin
        send(cancel(session, make_order_id(0, random.below(config_.num_lanes), random.below(64), 0)), port);
        return;
      end
      port = order.session / 256;
      session = random.chance(92) ? order.session : pick_session(port);
      send(cancel(session, order.id, order.instrument), port);
      return;
    end
    roll -= cancel_percent;
    if (roll < replace_percent) begin
      int level, quantity;
      order = pick_live_order();
      if (order == null || order.display != 0) begin
        random_add(port, session);
        return;
      end
      port = order.session / 256;
      session = order.session;
      if (random.chance(35)) begin
        level = order.level;
        quantity = order.open > 1 ? random.range(1, order.open - 1) : order.open;
      end else begin
        level = random_level(order.instrument, order.side);
        quantity = random.range(0, quantity_max);
      end
      if (random.chance(5)) send(replace(session, order.id, order.instrument, base(order.instrument) + level, quantity, 0, 1), port);
      else send(replace(session, order.id, order.instrument, base(order.instrument) + level, quantity,
                        random.chance(25) ? random.range(1, 3) : 0), port);
      return;
    end
    roll -= replace_percent;
    if (roll < mass_percent && random.chance(30)) begin
      if (random.chance(70)) send(mass_cancel(session, 0, session), port);
      else send(mass_cancel(port * 256 + 1, 1, config_.sess_firm[port * 256 + 1]), port);
      return;
    end
    roll -= mass_percent;
    // Skipped when off, so streams without phase changes stay as they were
    if (phase_percent > 0 && roll < phase_percent) begin
      if (spread_mix) random_relation_phase(port);
      else random_phase(port);
      return;
    end
    roll -= phase_percent;
    if (roll < control_percent) begin
      int instrument = random.below(instruments);
      send(control(port * 256, ACTION_REFERENCE, instrument, 0, 0, base(instrument) + random.range(100, 150)), port);
      return;
    end
    random_add(port, session);
  endfunction

  // Phase change of one of the first eight instruments, so that each of them
  // often goes through a call phase and back, now and then of all of them
  function void random_phase(int port);
    int roll = random.below(100);
    int phase = roll < 40 ? PHASE_OPEN : roll < 65 ? PHASE_PREOPEN : roll < 85 ? PHASE_HALTED : PHASE_CLOSED;
    bit all = random.chance(5);
    int instrument = random.below(instruments < 8 ? instruments : 8);
    send(control(port * 256, ACTION_PHASE, all ? 0 : instrument, all, phase), port);
  endfunction

  // --------------------------------------------------------------------------
  // Spread mix
  // --------------------------------------------------------------------------
  // Best implied level of a book side as the shadow book implies it, -1 when
  // there is none. It only aims the stimulus, the model decides the outcome.
  function int implied_level(int instrument, bit side);
    int best = -1;
    for (int spread = 0; spread < instruments; spread++) begin
      int front, back, offset, first, second, level;
      if (!config_.is_spread(spread)) continue;
      front = config_.instr_front[spread];
      back = config_.instr_back[spread];
      if (instrument != spread && instrument != front && instrument != back) continue;
      if (shadow_book.phase[spread] != PHASE_OPEN || shadow_book.phase[front] != PHASE_OPEN ||
          shadow_book.phase[back] != PHASE_OPEN)
        continue;
      offset = base(front) - base(back) - base(spread);
      if (instrument == spread) begin
        first = shadow_book.best_level(front, side);
        second = shadow_book.best_level(back, !side);
        level = first - second + offset;
      end else if (instrument == front) begin
        first = shadow_book.best_level(spread, side);
        second = shadow_book.best_level(back, side);
        level = first + second - offset;
      end else begin
        first = shadow_book.best_level(front, side);
        second = shadow_book.best_level(spread, !side);
        level = first - second + offset;
      end
      if (first < 0 || second < 0 || level < 0 || level >= LEVELS) continue;
      if (best < 0 || (side ? level < best : level > best)) best = level;
    end
    return best;
  endfunction

  // Legs and spreads of the table, found once per stream
  function void find_relations();
    relation_legs.delete();
    relation_spreads.delete();
    for (int i = 0; i < instruments; i++) begin
      if (config_.is_spread(i)) relation_spreads.push_back(i);
      else if (config_.holds_relation(i)) relation_legs.push_back(i);
    end
    relations_found = 1;
  endfunction

  // Phase change of a leg, now and then of a spread or of every instrument.
  // A leg that leaves OPEN deactivates up to two relations, and its return
  // runs an uncross that ignores implied liquidity.
  function void random_relation_phase(int port);
    int roll = random.below(100);
    int phase = roll < 45 ? PHASE_OPEN : roll < 65 ? PHASE_HALTED : roll < 90 ? PHASE_PREOPEN : PHASE_CLOSED;
    bit all = random.chance(4);
    int instrument;
    if (!relations_found) find_relations();
    if (relation_legs.size() == 0) begin
      random_phase(port);
      return;
    end
    if (relation_spreads.size() > 0 && random.chance(25))
      instrument = relation_spreads[random.below(relation_spreads.size())];
    else instrument = relation_legs[random.below(relation_legs.size())];
    send(control(port * 256, ACTION_PHASE, all ? 0 : instrument, all, phase), port);
  endfunction

  // Heartbeats on every port up to the current stream time
  function void heartbeats_all(int skew_ns = 0);
    clock_ns += 2;
    for (int p = 0; p < PORTS; p++) begin
      msg_t msg = heartbeat(p * 256);
      msg.timestamp = 64'(clock_ns);
      send(msg, p, skew_ns, 1);
    end
  endfunction
endclass
