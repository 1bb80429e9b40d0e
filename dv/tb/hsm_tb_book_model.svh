// ============================================================================
// hsm_tb_book_model.svh : router, lanes and output merger reference model
// ============================================================================

// Causes of implied top updates and price ties of a sweep, for coverage
typedef enum int {
  TOP_MESSAGE     = 0,
  TOP_BARRIER     = 1,
  TOP_MASS_CANCEL = 2,
  TOP_KILL        = 3
} top_cause_e;

typedef enum int {
  TIE_REAL_IMPLIED = 0,
  TIE_TWO_IMPLIED  = 1
} implied_tie_e;

// Source level of an implied run that still holds orders
typedef struct {
  int instrument;
  bit side;
  int level;
  int order_key;
} source_level_t;

class hsm_tb_order;
  int lane;
  int slot;
  int gen;
  bit transient;
  logic [25:0] id;
  int instrument;
  bit side;
  int level;
  int session;
  int firm;
  int original;
  int open;
  int shown;
  int display;
  int filled;
  int cancelled;
  bit resting;
  longint arrival;
endclass

// Instrument table write, applied from its first sequence number on
typedef struct {
  logic [63:0]  first_seq;
  int           instrument;
  table_entry_t previous;
  table_entry_t written;
} table_write_t;

class hsm_tb_lane_state;
  hsm_tb_order slots[int];
  int generation[int];
  int never_used;
  int free_queue[$];
  int transient_count;
endclass

class hsm_tb_book_model;
  hsm_tb_config config_;
  hsm_tb_lane_state lanes[MAX_LANES];
  hsm_tb_order book[int][$];
  hsm_tb_order orders[$];
  int phase[INSTRUMENTS];
  int reference[INSTRUMENTS];

  // Table as the router holds it. Lane, index and base stay in config_,
  // because they cannot change while an entry holds a relation.
  bit configured[INSTRUMENTS];
  int kind[INSTRUMENTS];
  int front_leg[INSTRUMENTS];
  int back_leg[INSTRUMENTS];
  table_write_t table_writes[$];
  int next_table_write;

  // Relations and the lane phase flags
  int relations[INSTRUMENTS][$];
  int relation_members[MAX_LANES][$];
  bit open_flag[INSTRUMENTS];
  implied_top_t published[INSTRUMENTS][2];

  // Best level of each book side, dropped on every change of that side
  int best_cache[int];

  // Kept source levels of the implied run in work, in publishing order
  source_level_t run_levels[$];

  report_t reports[$];
  md_t updates[$];
  longint report_seq;
  longint md_seq;
  longint arrival_count;

  // Context of the message in work
  logic [63:0] seq;
  bit late;
  hsm_tb_order touched[$];
  int touched_instruments[$];
  bit check_invariants = 1;
  int errors;

  // LANE_ENABLE changes by the first sequence number they apply to. The
  // configuration's enables hold while none is noted.
  logic [63:0] enable_from[$];
  bit [MAX_LANES-1:0] enable_mask[$];
  bit [MAX_LANES-1:0] lane_mask;

  // Coverage hooks
  hsm_tb_coverage coverage;
  int fok_shown;
  int last_fills;
  int last_levels_swept;
  int reject_count[32];
  int cancel_count[8];
  int fill_count;
  int implied_fill_count;
  int implied_top_beats;
  int uncross_count;
  longint uncross_volume;

  function new(hsm_tb_config config_);
    this.config_ = config_;
    reset();
  endfunction

  function void reset();
    foreach (lanes[l]) begin
      lanes[l] = new();
    end
    book.delete();
    orders.delete();
    reports.delete();
    updates.delete();
    report_seq = 0;
    md_seq = 0;
    uncross_count = 0;
    uncross_volume = 0;
    implied_fill_count = 0;
    implied_top_beats = 0;
    best_cache.delete();
    run_levels.delete();
    for (int i = 0; i < INSTRUMENTS; i++) begin
      phase[i] = config_.instr_phase[i];
      reference[i] = config_.instr_ref[i];
      configured[i] = config_.instr_configured[i];
      kind[i] = config_.instr_kind[i];
      front_leg[i] = config_.instr_front[i];
      back_leg[i] = config_.instr_back[i];
      open_flag[i] = 0;
    end

    // config_ holds the table after the last write, so undo the writes
    // noted during the run; they come back at their sequence numbers
    for (int w = table_writes.size() - 1; w >= 0; w--) load_entry(table_writes[w].instrument, table_writes[w].previous);
    next_table_write = 0;
    rebuild_relations();
    foreach (published[i]) begin
      published[i][0] = none_top(i, 0);
      published[i][1] = none_top(i, 1);
    end
  endfunction

  // --------------------------------------------------------------------------
  // Table and relations
  // --------------------------------------------------------------------------
  function void load_entry(int instrument, table_entry_t value);
    configured[instrument] = value.configured;
    kind[instrument]       = value.kind;
    front_leg[instrument]  = value.kind == KIND_SPREAD ? value.front : -1;
    back_leg[instrument]   = value.kind == KIND_SPREAD ? value.back : -1;
    phase[instrument]      = value.phase;
    reference[instrument]  = value.reference;
  endfunction

  // A write accepted while the engine was stopped, before message first_seq
  function void note_table_write(logic [63:0] first_seq, int instrument, table_entry_t previous, table_entry_t written);
    table_write_t write;
    write.first_seq  = first_seq;
    write.instrument = instrument;
    write.previous   = previous;
    write.written    = written;
    table_writes.push_back(write);
  endfunction

  // Apply an accepted write now. The rules keep all three instruments of a
  // new relation out of OPEN, so the lane starts it inactive with no
  // published top.
  function void apply_table_write(int instrument, table_entry_t written);
    bit was_spread = is_spread(instrument);
    load_entry(instrument, written);
    rebuild_relations();
    if (!was_spread && is_spread(instrument)) begin
      int members[3] = '{instrument, front_leg[instrument], back_leg[instrument]};
      foreach (members[m]) begin
        open_flag[members[m]] = 0;
        published[members[m]][0] = none_top(members[m], 0);
        published[members[m]][1] = none_top(members[m], 1);
      end
    end
  endfunction

  function void apply_due_writes(logic [63:0] seq);
    while (next_table_write < table_writes.size() && !seq_earlier(seq, table_writes[next_table_write].first_seq)) begin
      apply_table_write(table_writes[next_table_write].instrument, table_writes[next_table_write].written);
      next_table_write++;
    end
  endfunction

  function bit is_spread(int instrument);
    return configured[instrument] && kind[instrument] == KIND_SPREAD;
  endfunction

  function bit holds_relation(int instrument);
    return relations[instrument].size() > 0;
  endfunction

  // Spreads of every instrument's relations in ascending order, and the
  // instruments of each lane that hold a relation slot
  function void rebuild_relations();
    bit member[INSTRUMENTS];
    foreach (relations[i]) relations[i].delete();
    foreach (relation_members[l]) relation_members[l].delete();
    for (int s = 0; s < INSTRUMENTS; s++) if (is_spread(s)) begin
      relations[s].push_back(s);
      relations[front_leg[s]].push_back(s);
      relations[back_leg[s]].push_back(s);
      member[s] = 1;
      member[front_leg[s]] = 1;
      member[back_leg[s]] = 1;
    end
    for (int i = 0; i < INSTRUMENTS; i++)
      if (member[i] && config_.instr_lane[i] < MAX_LANES) relation_members[config_.instr_lane[i]].push_back(i);
  endfunction

  function bit relation_active(int spread);
    return open_flag[spread] && open_flag[front_leg[spread]] && open_flag[back_leg[spread]];
  endfunction

  // Level constant of a relation, saturated to 12 bits signed
  function int relation_offset(int spread);
    longint offset = longint'(config_.instr_base[front_leg[spread]]) - longint'(config_.instr_base[back_leg[spread]]) -
                     longint'(config_.instr_base[spread]);
    if (offset < OFFSET_MIN) return OFFSET_MIN;
    if (offset > OFFSET_MAX) return OFFSET_MAX;
    return int'(offset);
  endfunction

  // Source books of an implied price of target on side, in source order
  function void implied_sources(int spread, int target, bit side, output int instrument_a, output bit side_a,
                                output int instrument_b, output bit side_b);
    if (target == spread) begin
      instrument_a = front_leg[spread];
      instrument_b = back_leg[spread];
      side_b = !side;
    end else if (target == front_leg[spread]) begin
      instrument_a = spread;
      instrument_b = back_leg[spread];
      side_b = side;
    end else begin
      instrument_a = front_leg[spread];
      instrument_b = spread;
      side_b = !side;
    end
    side_a = side;
  endfunction

  // Implied level of target on side through one active relation, with the
  // source best levels; 0 when a source is empty or the level is off the band
  function bit implied_price(int spread, int target, bit side, output int level, output int level_a,
                             output int level_b);
    int instrument_a, instrument_b;
    bit side_a, side_b;
    int offset = relation_offset(spread);
    level = 0;
    implied_sources(spread, target, side, instrument_a, side_a, instrument_b, side_b);
    level_a = best_level(instrument_a, side_a);
    level_b = best_level(instrument_b, side_b);
    if (level_a < 0 || level_b < 0) return 0;
    if (target == front_leg[spread]) level = level_a + level_b - offset;
    else level = level_a - level_b + offset;
    return level >= 0 && level < LEVELS;
  endfunction

  // Best implied price of target on side over its active relations; ties
  // go to the spread with the lower instrument number
  function bit best_implied(int target, bit side, output int level, output int spread);
    bit found = 0;
    level = 0;
    spread = -1;
    for (int r = 0; r < relations[target].size(); r++) begin
      int candidate, level_a, level_b;
      if (!relation_active(relations[target][r])) continue;
      if (!implied_price(relations[target][r], target, side, candidate, level_a, level_b)) continue;
      if (!found || (side ? candidate < level : candidate > level)) begin
        found = 1;
        level = candidate;
        spread = relations[target][r];
      end
    end
    return found;
  endfunction

  function implied_top_t none_top(int instrument, bit side);
    implied_top_t top = '0;
    top.instrument = 10'(instrument);
    top.side = side;
    return top;
  endfunction

  // Implied top as published: the better price, quantities summed on a tie
  function implied_top_t implied_top(int target, bit side);
    implied_top_t top = none_top(target, side);
    for (int r = 0; r < relations[target].size(); r++) begin
      int spread = relations[target][r];
      int level, level_a, level_b;
      int instrument_a, instrument_b;
      bit side_a, side_b;
      longint total_a, total_b, quantity;
      if (!relation_active(spread)) continue;
      if (!implied_price(spread, target, side, level, level_a, level_b)) continue;
      implied_sources(spread, target, side, instrument_a, side_a, instrument_b, side_b);
      total_a = visible_total(instrument_a, side_a, level_a);
      total_b = visible_total(instrument_b, side_b, level_b);
      quantity = total_a < total_b ? total_a : total_b;
      if (!top.exists || (side ? level < int'(top.level) : level > int'(top.level))) begin
        top.exists = 1;
        top.level = 8'(level);
        top.quantity = 32'(quantity);
      end else if (level == int'(top.level)) begin
        top.quantity += 32'(quantity);
      end
    end
    return top;
  endfunction

  // Tops of one lane that differ from the last published, two to a beat
  function void publish_tops(int lane, int cause = TOP_MESSAGE);
    implied_top_t changed[$];
    if (lane < 0 || lane >= MAX_LANES) return;
    for (int m = 0; m < relation_members[lane].size(); m++) begin
      int instrument = relation_members[lane][m];
      for (int side = 0; side < 2; side++) begin
        implied_top_t top = implied_top(instrument, side);
        if (top != published[instrument][side]) begin
          changed.push_back(top);
          published[instrument][side] = top;
        end
      end
    end
    for (int i = 0; i < changed.size(); i += 2) begin
      implied_pair_t pair = '0;
      pair.first = changed[i];
      if (i + 1 < changed.size()) begin
        pair.two = 1;
        pair.second = changed[i+1];
      end
      emit_implied_tops(pair);
      implied_top_beats++;
    end
    if (coverage != null && changed.size() > 0) coverage.sample_top_cause(cause);
  endfunction

  // --------------------------------------------------------------------------
  // Output beats
  // --------------------------------------------------------------------------
  function report_t new_report(int kind);
    report_t report = '0;
    report.kind        = 4'(kind);
    report.global_seq  = seq;
    report.late        = late;
    return report;
  endfunction

  function void emit_report(report_t report);
    report.channel_seq = 64'(report_seq++);
    reports.push_back(report);
    if (report.kind == RPT_REJECT) reject_count[report.reason]++;
    if (report.kind == RPT_CANCELLED) cancel_count[report.reason]++;
  endfunction

  function void emit_md(int kind, int instrument, bit side, int price, int quantity, int new_phase = 0,
                        int imbalance = 0, bit auction = 0, bit implied = 0);
    md_t update = '0;
    update.kind        = 4'(kind);
    update.global_seq  = seq;
    update.late        = late;
    update.instrument  = 10'(instrument);
    update.side        = side;
    update.price       = 32'(price);
    update.quantity    = 32'(quantity);
    update.phase       = 2'(new_phase);
    update.imbalance   = 32'(imbalance);
    update.auction     = auction;
    update.implied     = implied;
    update.channel_seq = 64'(md_seq++);
    updates.push_back(update);
  endfunction

  function void emit_implied_tops(implied_pair_t pair);
    md_implied_t update = '0;
    update.kind        = 4'(MD_IMPLIED);
    update.global_seq  = seq;
    update.late        = late;
    update.pair        = pair;
    update.channel_seq = 64'(md_seq++);
    updates.push_back(md_t'(update));
  endfunction

  function void reject(msg_t msg, int reason);
    report_t report = new_report(RPT_REJECT);
    report.reason     = 5'(reason);
    report.side       = msg.side;
    report.session    = msg.session;
    report.instrument = msg.instrument;
    report.order_id   = msg.order_id[25:0];
    report.quantity   = msg.quantity;
    report.tail       = msg.client_id;
    emit_report(report);
  endfunction

  function void report_order(int kind, hsm_tb_order order, int quantity, int reason, logic [47:0] client_id);
    report_t report = new_report(kind);
    report.reason     = 5'(reason);
    report.side       = order.side;
    report.session    = 12'(order.session);
    report.instrument = 10'(order.instrument);
    report.order_id   = order.id;
    report.quantity   = 16'(quantity);
    report.tail       = client_id;
    emit_report(report);
  endfunction

  function void report_fill(hsm_tb_order order, bit aggressor, int quantity, int price, bit implied = 0);
    report_t report = new_report(RPT_FILL);
    report.aggressor  = aggressor;
    report.side       = order.side;
    report.session    = 12'(order.session);
    report.instrument = 10'(order.instrument);
    report.order_id   = order.id;
    report.quantity   = 16'(quantity);
    report.tail       = {16'(order.open), 32'(price)};
    report.implied    = implied;
    emit_report(report);
  endfunction

  // --------------------------------------------------------------------------
  // Book helpers
  // --------------------------------------------------------------------------
  function int book_key(int instrument, bit side, int level);
    return ((instrument * 2 + int'(side)) * LEVELS) + level;
  endfunction

  function int visible_total(int instrument, bit side, int level);
    int key = book_key(instrument, side, level);
    int total = 0;
    if (book.exists(key)) for (int i = 0; i < book[key].size(); i++) total += book[key][i].shown;
    return total;
  endfunction

  function bit level_occupied(int instrument, bit side, int level);
    int key = book_key(instrument, side, level);
    return book.exists(key) && book[key].size() > 0;
  endfunction

  // Best level of a side, -1 when empty
  function int best_level(int instrument, bit side);
    int side_key = instrument * 2 + int'(side);
    int best = -1;
    if (best_cache.exists(side_key)) return best_cache[side_key];
    if (!side) begin
      for (int l = LEVELS - 1; l >= 0; l--) if (level_occupied(instrument, side, l)) begin
        best = l;
        break;
      end
    end else begin
      for (int l = 0; l < LEVELS; l++) if (level_occupied(instrument, side, l)) begin
        best = l;
        break;
      end
    end
    best_cache[side_key] = best;
    return best;
  endfunction

  function bit crosses(int instrument, bit side, int level);
    int best = best_level(instrument, !side);
    if (best < 0) return 0;
    return side ? (best >= level) : (best <= level);
  endfunction

  function void publish_level(int instrument, bit side, int level);
    emit_md(MD_LEVEL, instrument, side, config_.instr_base[instrument] + level,
            visible_total(instrument, side, level));
  endfunction

  function void append(hsm_tb_order order);
    int key = book_key(order.instrument, order.side, order.level);
    order.resting = 1;
    order.arrival = arrival_count++;
    book[key].push_back(order);
    best_cache.delete(order.instrument * 2 + int'(order.side));
  endfunction

  function void unlink(hsm_tb_order order);
    int key = book_key(order.instrument, order.side, order.level);
    for (int i = 0; i < book[key].size(); i++) if (book[key][i] == order) begin
      book[key].delete(i);
      break;
    end
    order.resting = 0;
    best_cache.delete(order.instrument * 2 + int'(order.side));
  endfunction

  function void free_slot(hsm_tb_order order);
    hsm_tb_lane_state lane;
    if (order.transient) return;
    lane = lanes[order.lane];
    lane.slots.delete(order.slot);
    lane.generation[order.slot] = (order.gen + 1) % 256;
    lane.free_queue.push_back(order.slot);
  endfunction

  function void touch(hsm_tb_order order);
    touched.push_back(order);
  endfunction

  // Cancel a resting order and publish its level
  function void cancel_resting(hsm_tb_order order, int reason, logic [47:0] client_id, bit publish = 1);
    int quantity = order.open;
    unlink(order);
    order.cancelled += quantity;
    order.open  = 0;
    order.shown = 0;
    report_order(RPT_CANCELLED, order, quantity, reason, client_id);
    free_slot(order);
    touch(order);
    if (publish) publish_level(order.instrument, order.side, order.level);
  endfunction

  // --------------------------------------------------------------------------
  // Matching
  // --------------------------------------------------------------------------
  // The shown part of what counts is left in fok_shown
  function int fok_available(hsm_tb_order order, int stp);
    int available = 0;
    bit opposite = !order.side;
    int best = best_level(order.instrument, opposite);
    fok_shown = 0;
    if (best < 0) return 0;
    for (int step = 0; step < LEVELS; step++) begin
      int level = opposite ? best + step : best - step;
      int key;
      if (level < 0 || level >= LEVELS) break;
      if (order.side ? level < order.level : level > order.level) break;
      key = book_key(order.instrument, opposite, level);
      if (!book.exists(key)) continue;
      for (int i = 0; i < book[key].size(); i++) begin
        hsm_tb_order resting = book[key][i];
        if (resting.firm == order.firm && stp != STP_NONE) begin
          if (stp == STP_RESTING) continue;
          // The level of a same-firm order counts only what shows ahead of it
          available = 0;
          fok_shown = 0;
          for (int l = 0; l < step; l++) begin
            int passed = opposite ? best + l : best - l;
            int passed_key = book_key(order.instrument, opposite, passed);
            if (book.exists(passed_key))
              for (int j = 0; j < book[passed_key].size(); j++) begin
                available += book[passed_key][j].open;
                fok_shown += book[passed_key][j].shown;
              end
          end
          for (int j = 0; j < i; j++) begin
            available += book[key][j].shown;
            fok_shown += book[key][j].shown;
          end
          return available;
        end
        available += resting.open;
        fok_shown += resting.shown;
      end
    end
    return available;
  endfunction

  // Sweep the opposite side, real and implied; gives 1 when STP stopped the
  // incoming order
  function bit sweep(hsm_tb_order order, int stp, bit with_implied = 1);
    bit opposite = !order.side;
    bit stopped = 0;
    int stp_steps[$];
    last_levels_swept = 0;
    while (order.open > 0 && !stopped) begin
      int level = best_level(order.instrument, opposite);
      int implied_level, spread;
      bit real_ok, implied_ok;
      int key;
      bit taken = 0;

      // Candidates within the limit, the real book first on a tie
      real_ok = level >= 0 && !(order.side ? level < order.level : level > order.level);
      implied_ok = with_implied && best_implied(order.instrument, opposite, implied_level, spread) &&
                   !(order.side ? implied_level < order.level : implied_level > order.level);
      if (!real_ok && !implied_ok) break;
      if (implied_ok && (!real_ok || (opposite ? implied_level < level : implied_level > level))) begin
        if (coverage != null && relations_at(order.instrument, opposite, implied_level) > 1)
          coverage.sample_implied_tie(TIE_TWO_IMPLIED);
        stopped = implied_step(order, stp, spread, implied_level);
        continue;
      end
      if (coverage != null && implied_ok && implied_level == level) coverage.sample_implied_tie(TIE_REAL_IMPLIED);

      end_implied_run();
      key = book_key(order.instrument, opposite, level);
      last_levels_swept++;
      while (order.open > 0 && book[key].size() > 0) begin
        hsm_tb_order resting = book[key][0];
        if (resting.firm == order.firm && stp != STP_NONE) begin
          stp_steps.push_back(last_levels_swept - 1);
          if (stp == STP_AGGRESSOR) begin
            stopped = 1;
            break;
          end
          cancel_resting(resting, C_STP_RESTING, '0, 0);
          taken = 1;
          if (stp == STP_BOTH) begin
            stopped = 1;
            break;
          end
          continue;
        end
        begin
          int quantity = order.open < resting.shown ? order.open : resting.shown;
          int price = config_.instr_base[order.instrument] + level;
          order.open     -= quantity;
          order.filled   += quantity;
          resting.open   -= quantity;
          resting.shown  -= quantity;
          resting.filled += quantity;
          report_fill(order, 1, quantity, price);
          report_fill(resting, 0, quantity, price);
          emit_md(MD_TRADE, order.instrument, order.side, price, quantity);
          last_fills++;
          fill_count++;
          taken = 1;
          touch(resting);
          settle_fill(resting);
        end
      end
      if (taken) publish_level(order.instrument, opposite, level);
      if (!taken) break;
    end
    end_implied_run();
    if (coverage != null)
      foreach (stp_steps[i])
        coverage.sample_stp(stp, stp_steps[i] == 0 ? STP_FIRST_LEVEL :
                                 stp_steps[i] == last_levels_swept - 1 ? STP_LAST_LEVEL : STP_INNER_LEVEL,
                            last_levels_swept);
    return stopped;
  endfunction

  // A resting order after a fill leaves the book or refreshes at the tail
  function void settle_fill(hsm_tb_order order);
    if (order.open == 0) begin
      unlink(order);
      free_slot(order);
    end else if (order.shown == 0) begin
      unlink(order);
      order.shown = order.display < order.open ? order.display : order.open;
      append(order);
    end
  endfunction

  // One step against the implied price of a relation: STP on the two
  // source heads, or one fill of the aggressor with both. Gives 1 when the
  // sweep must stop.
  function bit implied_step(hsm_tb_order order, int stp, int spread, int level);
    int instrument_a, instrument_b;
    bit side_a, side_b;
    int level_a, level_b;
    hsm_tb_order head_a, head_b;
    bit same_a, same_b;
    int quantity, price, price_a, price_b;

    implied_sources(spread, order.instrument, !order.side, instrument_a, side_a, instrument_b, side_b);
    level_a = best_level(instrument_a, side_a);
    level_b = best_level(instrument_b, side_b);
    head_a = book[book_key(instrument_a, side_a, level_a)][0];
    head_b = book[book_key(instrument_b, side_b, level_b)][0];

    // Self-trade prevention against either head, source A first
    same_a = stp != STP_NONE && head_a.firm == order.firm;
    same_b = stp != STP_NONE && head_b.firm == order.firm;
    if (same_a || same_b) begin
      if (coverage != null) coverage.sample_implied_stp(stp, same_a, same_b);
      if (stp == STP_AGGRESSOR) return 1;
      if (same_a) begin
        cancel_resting(head_a, C_STP_RESTING, '0, 0);
        settle_source(spread, 0, instrument_a, side_a, level_a);
      end
      if (same_b) begin
        cancel_resting(head_b, C_STP_RESTING, '0, 0);
        settle_source(spread, 1, instrument_b, side_b, level_b);
      end
      return stp == STP_BOTH;
    end

    // Fill at three prices, then the two source levels
    quantity = order.open;
    if (head_a.shown < quantity) quantity = head_a.shown;
    if (head_b.shown < quantity) quantity = head_b.shown;
    price   = config_.instr_base[order.instrument] + level;
    price_a = config_.instr_base[instrument_a] + level_a;
    price_b = config_.instr_base[instrument_b] + level_b;
    order.open    -= quantity;
    order.filled  += quantity;
    head_a.open   -= quantity;
    head_a.shown  -= quantity;
    head_a.filled += quantity;
    head_b.open   -= quantity;
    head_b.shown  -= quantity;
    head_b.filled += quantity;
    report_fill(order, 1, quantity, price, 1);
    report_fill(head_a, 0, quantity, price_a, 1);
    report_fill(head_b, 0, quantity, price_b, 1);
    emit_md(MD_TRADE, order.instrument, order.side, price, quantity, 0, 0, 0, 1);
    emit_md(MD_TRADE, instrument_a, !side_a, price_a, quantity, 0, 0, 0, 1);
    emit_md(MD_TRADE, instrument_b, !side_b, price_b, quantity, 0, 0, 0, 1);
    last_fills++;
    fill_count++;
    implied_fill_count++;
    if (coverage != null) coverage.sample_implied_fill(role(spread, order.instrument), order.side);
    touch(head_a);
    touch(head_b);
    settle_fill(head_a);
    settle_fill(head_b);
    settle_source(spread, 0, instrument_a, side_a, level_a);
    settle_source(spread, 1, instrument_b, side_b, level_b);
    return 0;
  endfunction

  // A source level that a fill or cancel emptied is published at once. One
  // that still holds orders waits for the end of the run, placed by spread
  // number and then source.
  function void settle_source(int spread, int source, int instrument, bit side, int level);
    source_level_t entry;
    int place;
    if (!level_occupied(instrument, side, level)) begin
      publish_level(instrument, side, level);
      return;
    end
    foreach (run_levels[i])
      if (run_levels[i].instrument == instrument && run_levels[i].side == side && run_levels[i].level == level) return;
    entry.instrument = instrument;
    entry.side       = side;
    entry.level      = level;
    entry.order_key  = spread * 2 + source;
    place = run_levels.size();
    while (place > 0 && run_levels[place-1].order_key > entry.order_key) place--;
    run_levels.insert(place, entry);
  endfunction

  // A level emptied later in the run has had its update already
  function void end_implied_run();
    foreach (run_levels[i])
      if (level_occupied(run_levels[i].instrument, run_levels[i].side, run_levels[i].level))
        publish_level(run_levels[i].instrument, run_levels[i].side, run_levels[i].level);
    run_levels.delete();
  endfunction

  // Active relations of target whose implied price on side is level
  function int relations_at(int target, bit side, int level);
    int count = 0;
    for (int r = 0; r < relations[target].size(); r++) begin
      int candidate, level_a, level_b;
      if (!relation_active(relations[target][r])) continue;
      if (implied_price(relations[target][r], target, side, candidate, level_a, level_b) && candidate == level) count++;
    end
    return count;
  endfunction

  // Place of an instrument in a relation: 0 spread, 1 front, 2 back
  function int role(int spread, int instrument);
    if (instrument == spread) return 0;
    return instrument == front_leg[spread] ? 1 : 2;
  endfunction

  // The price of an add or replace reaches the opposite side, real or implied
  function bit reaches(int instrument, bit side, int level);
    int implied_level, spread;
    if (crosses(instrument, side, level)) return 1;
    if (!best_implied(instrument, !side, implied_level, spread)) return 0;
    return side ? implied_level >= level : implied_level <= level;
  endfunction

  // Match, then cancel or rest the remainder
  function void execute(hsm_tb_order order, int tif, int stp, bit match, logic [47:0] client_id);
    bit stopped = 0;
    last_fills = 0;
    if (match) begin
      int available = tif == TIF_FOK ? fok_available(order, stp) : 0;
      if (tif == TIF_FOK && coverage != null)
        coverage.sample_fok(available < order.open ? FOK_SHORT : available == order.open ? FOK_EXACT : FOK_OVER,
                            available > fok_shown);
      if (tif == TIF_FOK && available < order.open) begin
        int quantity = order.open;
        order.cancelled += quantity;
        order.open = 0;
        report_order(RPT_CANCELLED, order, quantity, C_FOK, client_id);
        return;
      end
      stopped = sweep(order, stp, tif != TIF_FOK);
    end
    if (order.open > 0 && (stopped || tif != TIF_REST)) begin
      int quantity = order.open;
      order.cancelled += quantity;
      order.open = 0;
      report_order(RPT_CANCELLED, order, quantity, stopped ? C_STP_AGGRESSOR : C_IOC, client_id);
    end else if (order.open > 0) begin
      order.shown = (order.display != 0 && order.display < order.open) ? order.display : order.open;
      append(order);
      publish_level(order.instrument, order.side, order.level);
    end
    if (!order.resting) free_slot(order);
  endfunction

  // --------------------------------------------------------------------------
  // Lane commands
  // --------------------------------------------------------------------------
  function void lane_add(msg_t msg, int firm, int level, bit match);
    int lane_index = config_.instr_lane[msg.instrument];
    hsm_tb_lane_state lane = lanes[lane_index];
    hsm_tb_order order;

    if (msg.post_only && match && reaches(msg.instrument, msg.side, level)) begin
      reject(msg, R_POST_ONLY);
      return;
    end

    order = new();
    order.lane       = lane_index;
    order.instrument = msg.instrument;
    order.side       = msg.side;
    order.level      = level;
    order.session    = msg.session;
    order.firm       = firm;
    order.original   = msg.quantity;
    order.open       = msg.quantity;
    order.display    = msg.display;
    if (msg.tif == TIF_REST) begin
      if (lane.never_used < config_.lane_slots) begin
        order.slot = lane.never_used++;
        order.gen  = 0;
        if (coverage != null) coverage.sample_slot(SLOT_FRESH);
      end else if (lane.free_queue.size() > 0) begin
        order.slot = lane.free_queue.pop_front();
        order.gen  = lane.generation[order.slot];
        if (coverage != null) coverage.sample_slot(SLOT_FREE_QUEUE);
      end else begin
        if (coverage != null) coverage.sample_slot(SLOT_EXHAUSTED);
        reject(msg, R_NO_FREE_SLOT);
        return;
      end
      order.id = make_order_id(0, lane_index, order.slot, order.gen);
      lane.slots[order.slot] = order;
    end else begin
      order.transient = 1;
      order.id = make_transient_id(lane_index, lane.transient_count);
      lane.transient_count = (lane.transient_count + 1) % (1 << 23);
    end
    orders.push_back(order);
    touch(order);
    report_order(RPT_ACK, order, msg.quantity, 0, msg.client_id);
    execute(order, msg.tif, msg.stp, match, msg.client_id);
  endfunction

  function hsm_tb_order find_order(msg_t msg, int lane_index);
    hsm_tb_lane_state lane = lanes[lane_index];
    int slot = id_slot(msg.order_id);
    int outcome = LOOKUP_FOUND;
    if (msg.order_id[25]) outcome = LOOKUP_TRANSIENT;
    else if (slot >= config_.lane_slots) outcome = LOOKUP_BEYOND;
    else if (!lane.slots.exists(slot)) outcome = LOOKUP_EMPTY;
    else if (lane.slots[slot].gen != id_gen(msg.order_id)) outcome = LOOKUP_STALE;
    if (coverage != null) coverage.sample_lookup(outcome);
    return outcome == LOOKUP_FOUND ? lane.slots[slot] : null;
  endfunction

  function bit owner_ok(msg_t msg, hsm_tb_order order, int firm, bit priv_firm);
    return int'(msg.session) == order.session || (priv_firm && firm == order.firm);
  endfunction

  function void lane_cancel(msg_t msg, int firm, bit priv_firm);
    hsm_tb_order order = find_order(msg, id_lane(msg.order_id));
    if (order == null) begin
      reject(msg, R_UNKNOWN_ORDER);
      return;
    end
    if (!owner_ok(msg, order, firm, priv_firm)) begin
      reject(msg, R_NOT_OWNER);
      return;
    end
    cancel_resting(order, C_REQUESTED, msg.client_id);
  endfunction

  function void lane_replace(msg_t msg, int firm, bit priv_firm, int level, bit match);
    hsm_tb_order order = find_order(msg, id_lane(msg.order_id));
    bit keep;
    if (order == null) begin
      reject(msg, R_UNKNOWN_ORDER);
      return;
    end
    if (!owner_ok(msg, order, firm, priv_firm)) begin
      reject(msg, R_NOT_OWNER);
      return;
    end
    if (order.instrument != int'(msg.instrument)) begin
      reject(msg, R_INSTRUMENT_MISMATCH);
      return;
    end
    if (msg.quantity == 0) begin
      cancel_resting(order, C_REQUESTED, msg.client_id);
      return;
    end
    keep = level == order.level && int'(msg.quantity) < order.open;
    // A replace that keeps its place is checked too, because a resting
    // order can lie through an implied cross
    if (msg.post_only && match && reaches(order.instrument, order.side, level)) begin
      reject(msg, R_POST_ONLY);
      return;
    end
    touch(order);
    order.original += int'(msg.quantity) - order.open;
    report_order(RPT_REPLACED, order, msg.quantity, 0, msg.client_id);
    if (keep) begin
      order.open = msg.quantity;
      if (order.shown > order.open) order.shown = order.open;
      publish_level(order.instrument, order.side, order.level);
      return;
    end
    unlink(order);
    publish_level(order.instrument, order.side, order.level);
    order.level = level;
    order.open  = msg.quantity;
    execute(order, TIF_REST, msg.stp, match, msg.client_id);
  endfunction

  // Cancel every resting order of a lane that the filter picks, in slot order
  function void lane_mass(int lane_index, bit by_firm, int target, int reason);
    hsm_tb_lane_state lane = lanes[lane_index];
    hsm_tb_order picked[$];
    foreach (lane.slots[slot]) begin
      hsm_tb_order order = lane.slots[slot];
      if (by_firm ? order.firm == target : order.session == target) picked.push_back(order);
    end
    foreach (picked[i]) cancel_resting(picked[i], reason, '0);
  endfunction

  // --------------------------------------------------------------------------
  // Uncross
  // --------------------------------------------------------------------------
  function longint open_total(int instrument, bit side, int level);
    int key = book_key(instrument, side, level);
    longint total = 0;
    if (book.exists(key)) for (int i = 0; i < book[key].size(); i++) total += book[key][i].open;
    return total;
  endfunction

  // Price rule over every level of the band, level -1 when nothing crosses
  function void uncross_price(int instrument, output int level, output longint volume,
                              output longint imbalance, output bit surplus);
    longint demand[LEVELS];
    longint supply[LEVELS];
    longint best_distance = 0;
    longint reference_price = longint'(reference[instrument]);
    longint running = 0;
    level = -1;
    volume = 0;
    imbalance = 0;
    surplus = 0;

    for (int p = LEVELS - 1; p >= 0; p--) begin
      running += open_total(instrument, 0, p);
      demand[p] = running;
    end
    running = 0;
    for (int p = 0; p < LEVELS; p++) begin
      running += open_total(instrument, 1, p);
      supply[p] = running;
    end

    // Ascending scan with strict comparisons leaves the lower price on a full tie
    for (int p = 0; p < LEVELS; p++) begin
      longint executable = demand[p] < supply[p] ? demand[p] : supply[p];
      longint difference = demand[p] > supply[p] ? demand[p] - supply[p] : supply[p] - demand[p];
      longint price = longint'(config_.instr_base[instrument]) + p;
      longint distance = price > reference_price ? price - reference_price : reference_price - price;
      if (executable == 0) continue;
      if (level < 0 || executable > volume ||
          (executable == volume && difference < imbalance) ||
          (executable == volume && difference == imbalance && distance < best_distance)) begin
        level = p;
        volume = executable;
        imbalance = difference;
        best_distance = distance;
        surplus = supply[p] > demand[p];
      end
    end
    if (coverage != null) note_price_rule(instrument, demand, supply, volume, imbalance, best_distance);
  endfunction

  // Rule that decided the price. The specification rules out levels of
  // minimum imbalance that are not one range and a tie at the nearest
  // distance, so the model fails on either.
  function void note_price_rule(int instrument, longint demand[LEVELS], longint supply[LEVELS], longint volume,
                                longint imbalance, longint best_distance);
    int by_volume = 0, by_imbalance = 0, by_distance = 0;
    int low = LEVELS, high = -1;
    int rule, place;
    longint reference_level = longint'(reference[instrument]) - longint'(config_.instr_base[instrument]);
    for (int p = 0; p < LEVELS; p++) begin
      longint executable = demand[p] < supply[p] ? demand[p] : supply[p];
      longint difference = demand[p] > supply[p] ? demand[p] - supply[p] : supply[p] - demand[p];
      longint distance = longint'(p) > reference_level ? longint'(p) - reference_level : reference_level - longint'(p);
      if (volume == 0 || executable != volume) continue;
      by_volume++;
      if (difference != imbalance) continue;
      by_imbalance++;
      if (p < low) low = p;
      if (p > high) high = p;
      if (distance == best_distance) by_distance++;
    end
    if (volume == 0) rule = RULE_NONE;
    else if (by_volume == 1) rule = RULE_VOLUME;
    else if (by_imbalance == 1) rule = RULE_IMBALANCE;
    else if (by_distance == 1) rule = RULE_REFERENCE;
    else rule = RULE_LOWER;
    if (rule == RULE_LOWER || (volume != 0 && by_imbalance != high - low + 1)) begin
      $error("model: instrument %0d, %0d levels of minimum imbalance in %0d to %0d, %0d at the nearest distance",
             instrument, by_imbalance, low, high, by_distance);
      errors++;
    end
    if (reference_level < 0) place = REF_BELOW_BAND;
    else if (reference_level < low) place = REF_BELOW_RANGE;
    else if (reference_level <= high) place = REF_IN_RANGE;
    else if (reference_level < LEVELS) place = REF_ABOVE_RANGE;
    else place = REF_ABOVE_BAND;
    if (coverage != null) coverage.sample_price_rule(rule, place);
  endfunction

  function void uncross(int instrument);
    int level;
    longint volume, imbalance, remaining;
    bit surplus;
    int price;
    int bid_last = -1;
    int offer_last = -1;
    hsm_tb_order bids_in[$], offers_in[$];
    int bids_before[$], offers_before[$];

    uncross_price(instrument, level, volume, imbalance, surplus);
    uncross_count++;
    if (level < 0) begin
      emit_md(MD_AUCTION, instrument, 0, reference[instrument], 0);
      open_flag[instrument] = 1;
      return;
    end
    price = config_.instr_base[instrument] + level;
    emit_md(MD_AUCTION, instrument, surplus, price, int'(volume), 0, int'(imbalance));
    uncross_volume += volume;
    snapshot_crossing(instrument, level, bids_in, offers_in, bids_before, offers_before);

    // Allocation, head of best bid against head of best offer
    remaining = volume;
    while (remaining > 0) begin
      int bid_level = best_level(instrument, 0);
      int offer_level = best_level(instrument, 1);
      hsm_tb_order bid, offer;
      int quantity;
      if (bid_level < level || offer_level < 0 || offer_level > level) begin
        $error("model: uncross of instrument %0d ran out of orders with %0d left", instrument, remaining);
        errors++;
        return;
      end
      bid = book[book_key(instrument, 0, bid_level)][0];
      offer = book[book_key(instrument, 1, offer_level)][0];
      quantity = bid.shown < offer.shown ? bid.shown : offer.shown;
      if (longint'(quantity) > remaining) quantity = int'(remaining);
      bid.open     -= quantity;
      bid.shown    -= quantity;
      bid.filled   += quantity;
      offer.open   -= quantity;
      offer.shown  -= quantity;
      offer.filled += quantity;
      remaining    -= quantity;
      report_fill(bid, 0, quantity, price);
      report_fill(offer, 0, quantity, price);
      emit_md(MD_TRADE, instrument, 0, price, quantity, 0, 0, 1);
      fill_count++;
      touch(bid);
      touch(offer);
      bid_last = bid_level;
      offer_last = offer_level;
      settle_fill(bid);
      settle_fill(offer);
      if (!level_occupied(instrument, 0, bid_level)) publish_level(instrument, 0, bid_level);
      if (!level_occupied(instrument, 1, offer_level)) publish_level(instrument, 1, offer_level);
    end
    if (level_occupied(instrument, 0, bid_last)) publish_level(instrument, 0, bid_last);
    if (level_occupied(instrument, 1, offer_last)) publish_level(instrument, 1, offer_last);
    check_allocation(level, volume, bids_in, bids_before, 0);
    check_allocation(level, volume, offers_in, offers_before, 1);
    open_flag[instrument] = 1;
  endfunction

  // Resting orders at the uncross price or better, with their open quantity
  function void snapshot_crossing(int instrument, int level, ref hsm_tb_order bids[$], ref hsm_tb_order offers[$],
                                  ref int bids_open[$], ref int offers_open[$]);
    for (int p = 0; p < LEVELS; p++) begin
      int bid_key = book_key(instrument, 0, p);
      int offer_key = book_key(instrument, 1, p);
      if (p >= level && book.exists(bid_key)) for (int i = 0; i < book[bid_key].size(); i++) begin
        bids.push_back(book[bid_key][i]);
        bids_open.push_back(book[bid_key][i].open);
      end
      if (p <= level && book.exists(offer_key)) for (int i = 0; i < book[offer_key].size(); i++) begin
        offers.push_back(book[offer_key][i]);
        offers_open.push_back(book[offer_key][i].open);
      end
    end
  endfunction

  // The side with the smaller total at the uncross price fills in full, and
  // the other side's better-priced orders fill in full unless they alone
  // exceed the volume
  function void check_allocation(int level, longint volume, hsm_tb_order crossing[$], int opening[$], bit side);
    longint total = 0, better = 0;
    foreach (crossing[i]) begin
      total += opening[i];
      if (crossing[i].level != level) better += opening[i];
    end
    foreach (crossing[i]) begin
      bit full = total == volume || (crossing[i].level != level && better <= volume);
      if (full && crossing[i].open != 0) begin
        $error("model: uncross left %0d of order %0h on side %0d at level %0d (side total %0d, better %0d, volume %0d)",
               crossing[i].open, crossing[i].id, side, crossing[i].level, total, better, volume);
        errors++;
      end
    end
  endfunction

  // --------------------------------------------------------------------------
  // Router and merger order
  // --------------------------------------------------------------------------
  function void note_lane_enable(logic [63:0] first_seq, bit [MAX_LANES-1:0] mask);
    enable_from.push_back(first_seq);
    enable_mask.push_back(mask);
  endfunction

  function void select_lane_mask(logic [63:0] seq);
    for (int l = 0; l < MAX_LANES; l++) lane_mask[l] = config_.lane_enabled[l];
    foreach (enable_from[i]) if (!seq_earlier(seq, enable_from[i])) lane_mask = enable_mask[i];
  endfunction

  function bit lane_ok(int lane);
    return lane < config_.num_lanes && lane_mask[lane];
  endfunction

  // The lane hears of an instrument leaving OPEN only while it holds a
  // relation, and marks it OPEN again at the end of its uncross
  function void set_phase(int instrument, int new_phase, ref int opened[$]);
    if (new_phase == PHASE_OPEN && phase[instrument] != PHASE_OPEN) opened.push_back(instrument);
    if (new_phase != PHASE_OPEN && phase[instrument] == PHASE_OPEN && holds_relation(instrument))
      open_flag[instrument] = 0;
    phase[instrument] = new_phase;
  endfunction

  function void process(msg_t msg, int verdict, int firm, bit priv_firm, logic [63:0] seq, bit late);
    int instrument = int'(msg.instrument);
    this.seq  = seq;
    this.late = late;
    select_lane_mask(seq);
    apply_due_writes(seq);
    touched.delete();
    touched_instruments.delete();
    last_fills = 0;
    last_levels_swept = 0;

    if (verdict != R_ACCEPTED) begin
      reject(msg, verdict);
      return;
    end

    case (int'(msg.kind))
      MSG_ADD: begin
        int level;
        if (!configured[instrument]) begin
          reject(msg, R_UNKNOWN_INSTRUMENT);
          return;
        end
        if (!lane_ok(config_.instr_lane[instrument])) begin
          reject(msg, R_LANE_DISABLED);
          return;
        end
        if (phase[instrument] == PHASE_CLOSED ||
            (phase[instrument] != PHASE_OPEN && (msg.tif != TIF_REST || msg.post_only))) begin
          reject(msg, R_PHASE);
          return;
        end
        if (msg.market) level = msg.side ? 0 : LEVELS - 1;
        else level = int'($signed(msg.price)) - config_.instr_base[instrument];
        if (level < 0 || level >= LEVELS) begin
          reject(msg, R_OUT_OF_BAND);
          return;
        end
        touched_instruments.push_back(instrument);
        lane_add(msg, firm, level, phase[instrument] == PHASE_OPEN);
        publish_tops(config_.instr_lane[instrument]);
      end

      MSG_CANCEL: begin
        if (!lane_ok(id_lane(msg.order_id))) begin
          reject(msg, R_UNKNOWN_ORDER);
          return;
        end
        lane_cancel(msg, firm, priv_firm);
        publish_tops(id_lane(msg.order_id));
      end

      MSG_REPLACE: begin
        int level;
        if (!configured[instrument]) begin
          reject(msg, R_UNKNOWN_INSTRUMENT);
          return;
        end
        if (!lane_ok(config_.instr_lane[instrument])) begin
          reject(msg, R_LANE_DISABLED);
          return;
        end
        if (config_.instr_lane[instrument] != id_lane(msg.order_id)) begin
          reject(msg, R_INSTRUMENT_MISMATCH);
          return;
        end
        if (phase[instrument] == PHASE_CLOSED) begin
          reject(msg, R_PHASE);
          return;
        end
        level = int'($signed(msg.price)) - config_.instr_base[instrument];
        if (level < 0 || level >= LEVELS) begin
          reject(msg, R_OUT_OF_BAND);
          return;
        end
        touched_instruments.push_back(instrument);
        lane_replace(msg, firm, priv_firm, level, phase[instrument] == PHASE_OPEN);
        publish_tops(config_.instr_lane[instrument]);
      end

      MSG_MASS_CANCEL: begin
        report_t report = new_report(RPT_MASS_ACK);
        report.session = msg.session;
        report.tail    = msg.client_id;
        emit_report(report);
        for (int lane = 0; lane < config_.num_lanes; lane++)
          if (lane_ok(lane)) begin
            lane_mass(lane, msg.scope, int'(msg.order_id[11:0]), C_MASS);
            publish_tops(lane, TOP_MASS_CANCEL);
          end
      end

      MSG_CONTROL: begin
        report_t report = new_report(RPT_CONTROL_ACK);
        int opened[$];
        report.session    = msg.session;
        report.instrument = msg.instrument;
        report.tail       = msg.client_id;
        if (msg.action != ACTION_KILL && !msg.scope && !configured[instrument]) begin
          reject(msg, R_UNKNOWN_INSTRUMENT);
          return;
        end
        if (msg.action != ACTION_KILL && !msg.scope && !lane_ok(config_.instr_lane[instrument])) begin
          reject(msg, R_LANE_DISABLED);
          return;
        end
        emit_report(report);
        case (int'(msg.action))
          ACTION_PHASE: begin
            if (!msg.scope) begin
              emit_md(MD_PHASE, instrument, 0, 0, 0, msg.phase);
              set_phase(instrument, msg.phase, opened);
            end else begin
              // An instrument on a disabled lane keeps its phase
              for (int i = 0; i < INSTRUMENTS; i++)
                if (configured[i] && lane_ok(config_.instr_lane[i]) && phase[i] != int'(msg.phase)) begin
                  emit_md(MD_PHASE, i, 0, 0, 0, msg.phase);
                  set_phase(i, msg.phase, opened);
                end
            end
            for (int lane = 0; lane < config_.num_lanes; lane++)
              if (lane_ok(lane)) begin
                foreach (opened[i]) if (config_.instr_lane[opened[i]] == lane) begin
                  touched_instruments.push_back(opened[i]);
                  uncross(opened[i]);
                end
                publish_tops(lane, TOP_BARRIER);
              end
          end
          ACTION_REFERENCE: begin
            reference[instrument] = int'($signed(msg.price));
            emit_md(MD_REFERENCE, instrument, 0, reference[instrument], 0);
          end
          ACTION_KILL: begin
            for (int lane = 0; lane < config_.num_lanes; lane++)
              if (lane_ok(lane)) begin
                lane_mass(lane, 0, int'(msg.order_id[11:0]), C_KILL);
                publish_tops(lane, TOP_KILL);
              end
          end
          default: ;
        endcase
      end

      default: reject(msg, R_UNKNOWN_TYPE);
    endcase

    if (check_invariants) check_after_message();
  endfunction

  // --------------------------------------------------------------------------
  // Invariants
  // --------------------------------------------------------------------------
  function void check_order(hsm_tb_order order);
    if (order.filled + order.open + order.cancelled != order.original) begin
      $error("model: order %0h filled %0d open %0d cancelled %0d original %0d", order.id, order.filled,
             order.open, order.cancelled, order.original);
      errors++;
    end
  endfunction

  function void check_crossed(int instrument);
    int bid, ask;
    if (phase[instrument] != PHASE_OPEN) return;
    bid = best_level(instrument, 0);
    ask = best_level(instrument, 1);
    if (bid >= 0 && ask >= 0 && bid >= ask) begin
      $error("model: instrument %0d crossed in OPEN, bid level %0d ask level %0d", instrument, bid, ask);
      errors++;
    end
  endfunction

  function void check_after_message();
    foreach (touched[i]) check_order(touched[i]);
    foreach (touched_instruments[i]) check_crossed(touched_instruments[i]);
  endfunction

  function void check_all();
    foreach (orders[i]) check_order(orders[i]);
    for (int i = 0; i < INSTRUMENTS; i++) if (configured[i]) check_crossed(i);
  endfunction

  function int open_orders();
    int count = 0;
    foreach (lanes[l]) count += lanes[l].slots.num();
    return count;
  endfunction
endclass
