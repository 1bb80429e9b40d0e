// ============================================================================
// tb_lane_model_pkg.sv : reference order book of one lane
// ============================================================================

package tb_lane_model_pkg;

  import hsm_pkg::*;

  // ==========================================================================
  // Book model
  // ==========================================================================

  typedef struct {
    bit          valid;
    int unsigned gen;
    int unsigned instr;
    bit          side;
    int unsigned level;
    int unsigned session;
    int unsigned firm;
    int unsigned open;
    int unsigned visible;
    int unsigned display;
  } order_t;

  class lane_model;

    int unsigned     lane;
    int unsigned     slots;
    order_t          orders                [];
    int unsigned     never_used;
    int unsigned     free_slot             [$ ];
    int unsigned     free_gen              [$ ];
    int unsigned     transient_count;

    // Queues of slots per level, key {instr, side, level}
    int unsigned     book[int]                  [$];

    int unsigned     table_instrument[int];
    int unsigned     table_base[int];

    event_t          out                   [$ ];
    event_t          held;
    bit              held_valid;

    // Conservation counters
    longint unsigned added_qty;
    longint unsigned filled_qty;
    longint unsigned cancelled_qty;
    longint unsigned replaced_down;
    longint unsigned replaced_up;

    function new(int unsigned lane, int unsigned slots);
      this.lane  = lane;
      this.slots = slots;
      orders     = new[slots];
      reset();
    endfunction

    function void reset();
      foreach (orders[i]) orders[i].valid = 0;
      never_used = 0;
      free_slot.delete();
      free_gen.delete();
      transient_count = 0;
      book.delete();
      out.delete();
      held_valid = 0;
      added_qty = 0;
      filled_qty = 0;
      cancelled_qty = 0;
      replaced_down = 0;
      replaced_up = 0;
    endfunction

    function void configure(int unsigned local_index, int unsigned instrument, int unsigned base);
      table_instrument[local_index] = instrument;
      table_base[local_index] = base;
    endfunction

    static function int key(int unsigned instr, bit side, int unsigned level);
      return int'(instr) * 512 + int'(side) * 256 + int'(level);
    endfunction

    function bit level_exists(int unsigned instr, bit side, int unsigned level);
      int k = key(instr, side, level);
      return book.exists(k) && book[k].size() != 0;
    endfunction

    // Best level of one side: highest bid, lowest ask
    function bit best(int unsigned instr, bit side, output int unsigned level);
      for (int i = 0; i < 256; i++) begin
        int unsigned l = (side == SIDE_BUY) ? 255 - i : i;
        if (level_exists(instr, side, l)) begin
          level = l;
          return 1;
        end
      end
      return 0;
    endfunction

    function longint unsigned level_visible(int unsigned instr, bit side, int unsigned level);
      longint unsigned sum = 0;
      int k = key(instr, side, level);
      if (!book.exists(k)) return 0;
      for (int i = 0; i < book[k].size(); i++) sum += orders[book[k][i]].visible;
      return sum;
    endfunction

    static function bit reaches(bit side, int unsigned limit, int unsigned opposite);
      return (side == SIDE_BUY) ? (opposite <= limit) : (opposite >= limit);
    endfunction

    function bit book_crossed(int unsigned instr);
      int unsigned bid, ask;
      if (best(instr, SIDE_BUY, bid) && best(instr, SIDE_SELL, ask)) return bid >= ask;
      return 0;
    endfunction

    function longint unsigned open_total();
      longint unsigned sum = 0;
      foreach (orders[i]) if (orders[i].valid) sum += orders[i].open;
      return sum;
    endfunction

    // ------------------------------------------------------------------------
    // Event builders
    // ------------------------------------------------------------------------

    function event_t blank();
      event_t e;
      e = '0;
      return e;
    endfunction

    function order_id_t slot_id(int unsigned slot, int unsigned gen);
      order_id_t id;
      id.transient = 0;
      id.lane = LANE_W'(lane);
      id.slot = SLOT_W'(slot);
      id.gen = GEN_W'(gen);
      return id;
    endfunction

    function void emit_level(int unsigned instr, bit side, int unsigned level);
      event_t e = blank();
      e.kind = EVT_LEVEL;
      e.side = side;
      e.instrument = INSTR_W'(table_instrument[instr]);
      e.price = PRICE_W'(table_base[instr] + level);
      e.quantity = TOTAL_W'(level_visible(instr, side, level));
      out.push_back(e);
    endfunction

    function void emit_order(evt_kind_e kind, int unsigned reason, bit side,
                             int unsigned instrument, int unsigned session, order_id_t id,
                             int unsigned qty, logic [CLIENT_ID_W-1:0] client);
      event_t e = blank();
      e.kind = kind;
      e.reason = REASON_W'(reason);
      e.side = side;
      e.instrument = INSTR_W'(instrument);
      e.session = SESSION_W'(session);
      e.order_id = id;
      e.quantity = TOTAL_W'(qty);
      e.client_id = client;
      out.push_back(e);
    endfunction

    // A reject copies the fields of the command
    function void reject(lane_cmd_t cmd, int unsigned reason);
      emit_order(EVT_REJECT, reason, cmd.side, cmd.instrument, cmd.session, cmd.order_id,
                 cmd.quantity, cmd.client_id);
    endfunction

    function void release_slot(int unsigned slot, int unsigned gen);
      free_slot.push_back(slot);
      free_gen.push_back((gen + 1) % 256);
    endfunction

    function void remove_order(int unsigned slot);
      order_t o = orders[slot];
      int k = key(o.instr, o.side, o.level);
      for (int i = 0; i < book[k].size(); i++) begin
        if (book[k][i] == slot) begin
          book[k].delete(i);
          break;
        end
      end
      if (book[k].size() == 0) book.delete(k);
      orders[slot].valid = 0;
    endfunction

    function void rest_order(int unsigned slot, int unsigned gen, int unsigned instr, bit side,
                             int unsigned level, int unsigned session, int unsigned firm,
                             int unsigned qty, int unsigned display);
      int k = key(instr, side, level);
      orders[slot].valid = 1;
      orders[slot].gen = gen;
      orders[slot].instr = instr;
      orders[slot].side = side;
      orders[slot].level = level;
      orders[slot].session = session;
      orders[slot].firm = firm;
      orders[slot].open = qty;
      orders[slot].display = display;
      orders[slot].visible = (display != 0 && display < qty) ? display : qty;
      book[k].push_back(slot);
    endfunction

    // ------------------------------------------------------------------------
    // FOK pre-check in price-time order
    // ------------------------------------------------------------------------

    function bit fok_fillable(int unsigned instr, bit side, int unsigned limit, int unsigned qty,
                              int unsigned stp, int unsigned firm);
      longint unsigned passed = 0;
      bit opp = !side;
      for (int i = 0; i < 256; i++) begin
        int unsigned l = (opp == SIDE_BUY) ? 255 - i : i;
        int k = key(instr, opp, l);
        longint unsigned level_full = 0;
        longint unsigned ahead = 0;
        if (!reaches(side, limit, l)) continue;
        if (!book.exists(k)) continue;
        for (int j = 0; j < book[k].size(); j++) begin
          order_t o = orders[book[k][j]];
          bit same = o.firm == firm;
          if (stp == STP_NONE) begin
            level_full += o.open;
          end else if (stp == STP_RESTING) begin
            if (!same) level_full += o.open;
          end else begin
            if (same) return (passed + ahead) >= qty;
            ahead += o.visible;
            level_full += o.open;
          end
        end
        passed += level_full;
      end
      return passed >= qty;
    endfunction

    // ------------------------------------------------------------------------
    // Matching of an aggressor against the opposite side
    // ------------------------------------------------------------------------

    // Returns the remaining quantity; stop is set when STP ends the sweep.
    function int unsigned sweep(int unsigned instr, bit side, int unsigned limit, int unsigned qty,
                                int unsigned stp, int unsigned session, int unsigned firm,
                                order_id_t agg_id, logic [CLIENT_ID_W-1:0] client, output bit stop);
      int unsigned rem = qty;
      bit opp = !side;
      int unsigned l;
      stop = 0;
      while (rem > 0 && !stop && best(
          instr, opp, l
      ) && reaches(
          side, limit, l
      )) begin
        int k = key(instr, opp, l);
        bit changed = 0;
        while (rem > 0 && book.exists(
            k
        ) && book[k].size() > 0) begin
          int unsigned slot = book[k][0];
          order_t o = orders[slot];
          if (stp != STP_NONE && o.firm == firm) begin
            if (stp == STP_AGGRESSOR) begin
              stop = 1;
              break;
            end
            emit_order(EVT_CANCELLED, CXL_STP_RESTING, opp, table_instrument[instr], o.session,
                       slot_id(slot, o.gen), o.open, '0);
            cancelled_qty += o.open;
            remove_order(slot);
            release_slot(slot, o.gen);
            changed = 1;
            if (stp == STP_BOTH) begin
              stop = 1;
              break;
            end
          end else begin
            int unsigned q = (rem < o.visible) ? rem : o.visible;
            event_t e = blank();
            rem -= q;
            orders[slot].open -= q;
            orders[slot].visible -= q;
            filled_qty += 2 * q;
            e.kind = EVT_FILL;
            e.side = side;
            e.instrument = INSTR_W'(table_instrument[instr]);
            e.session = SESSION_W'(session);
            e.order_id = agg_id;
            e.quantity = TOTAL_W'(q);
            e.leaves = QTY_W'(rem);
            e.price = PRICE_W'(table_base[instr] + l);
            e.client_id = client;
            e.contra_session = SESSION_W'(o.session);
            e.contra_order_id = slot_id(slot, o.gen);
            e.contra_leaves = QTY_W'(orders[slot].open);
            out.push_back(e);
            changed = 1;
            if (orders[slot].open == 0) begin
              remove_order(slot);
              release_slot(slot, o.gen);
            end else if (orders[slot].visible == 0) begin
              int unsigned d = orders[slot].display;
              int unsigned op = orders[slot].open;
              orders[slot].visible = (d < op) ? d : op;
              void'(book[k].pop_front());
              book[k].push_back(slot);
            end
          end
        end
        if (changed) emit_level(instr, opp, l);
      end
      return rem;
    endfunction

    // ------------------------------------------------------------------------
    // Commands
    // ------------------------------------------------------------------------

    function void process(lane_cmd_t cmd);
      int start = out.size();
      case (cmd.op)
        CMD_ADD:         add(cmd);
        CMD_CANCEL:      cancel_or_replace(cmd);
        CMD_REPLACE:     cancel_or_replace(cmd);
        CMD_MASS_CANCEL: mass_cancel(cmd);
        CMD_UNCROSS:     uncross(cmd);
        default:         ;
      endcase
      close_message(start, cmd.last);
    endfunction

    // The last event of a message waits until the message ends, since a
    // command without its end mark (an uncross of a walk) may be followed by
    // one that gives no event
    function void close_message(int start, bit last);
      event_t fresh[$];
      while (out.size() > start) fresh.push_front(out.pop_back());
      if (held_valid) fresh.push_front(held);
      held_valid = 0;
      if (last) begin
        if (fresh.size() == 0) begin
          event_t e = blank();
          e.kind = EVT_NONE;
          fresh.push_back(e);
        end
        fresh[$].last = 1;
      end else if (fresh.size() != 0) begin
        held = fresh.pop_back();
        held_valid = 1;
      end
      while (fresh.size() != 0) out.push_back(fresh.pop_front());
    endfunction

    function bit crosses(int unsigned instr, bit side, int unsigned level, bit match);
      int unsigned l;
      return match && best(instr, !side, l) && reaches(side, level, l);
    endfunction

    function void add(lane_cmd_t cmd);
      int unsigned instr = cmd.local_instr;
      bit crossing = crosses(instr, cmd.side, cmd.level, cmd.match);
      order_id_t id;
      int unsigned slot = 0;
      int unsigned gen = 0;
      int unsigned rem;
      bit stop;
      if (cmd.post_only && crossing) begin
        reject(cmd, RSN_POST_ONLY);
        return;
      end
      if (cmd.tif == TIF_REST) begin
        if (never_used < slots) begin
          slot = never_used;
          gen  = 0;
          never_used++;
        end else if (free_slot.size() != 0) begin
          slot = free_slot.pop_front();
          gen  = free_gen.pop_front();
        end else begin
          reject(cmd, RSN_NO_FREE_SLOT);
          return;
        end
        id = slot_id(slot, gen);
      end else begin
        id = '0;
        id.transient = 1;
        id.lane = LANE_W'(lane);
        {id.slot, id.gen} = (SLOT_W + GEN_W)'(transient_count);
        transient_count++;
      end
      added_qty += cmd.quantity;
      emit_order(EVT_ACK, 0, cmd.side, cmd.instrument, cmd.session, id, cmd.quantity,
                 cmd.client_id);
      if (cmd.tif == TIF_FOK && !(crossing && fok_fillable(
              instr, cmd.side, cmd.level, cmd.quantity, cmd.stp, cmd.firm
          ))) begin
        emit_order(EVT_CANCELLED, CXL_FOK, cmd.side, cmd.instrument, cmd.session, id, cmd.quantity,
                   cmd.client_id);
        cancelled_qty += cmd.quantity;
        return;
      end
      rem = crossing ? sweep(
          instr,
          cmd.side,
          cmd.level,
          cmd.quantity,
          cmd.stp,
          cmd.session,
          cmd.firm,
          id,
          cmd.client_id,
          stop
      ) : cmd.quantity;
      if (!crossing) stop = 0;
      finish_aggressor(instr, cmd.side, cmd.level, rem, stop, cmd.tif, cmd.session, cmd.firm,
                       cmd.display, slot, gen, id, cmd.client_id, cmd.instrument);
    endfunction

    function void finish_aggressor(int unsigned instr, bit side, int unsigned level,
                                   int unsigned rem, bit stop, int unsigned tif,
                                   int unsigned session, int unsigned firm, int unsigned display,
                                   int unsigned slot, int unsigned gen, order_id_t id,
                                   logic [CLIENT_ID_W-1:0] client, int unsigned instrument);
      if (stop) begin
        emit_order(EVT_CANCELLED, CXL_STP_AGGRESSOR, side, instrument, session, id, rem, client);
        cancelled_qty += rem;
        if (tif == TIF_REST) release_slot(slot, gen);
      end else if (rem == 0) begin
        if (tif == TIF_REST) release_slot(slot, gen);
      end else if (tif == TIF_REST) begin
        rest_order(slot, gen, instr, side, level, session, firm, rem, display);
        emit_level(instr, side, level);
      end else begin
        emit_order(EVT_CANCELLED, (tif == TIF_FOK) ? CXL_FOK : CXL_IOC, side, instrument, session,
                   id, rem, client);
        cancelled_qty += rem;
      end
    endfunction

    function void cancel_or_replace(lane_cmd_t cmd);
      int unsigned slot = cmd.order_id.slot;
      order_t o;
      bit stop;
      int unsigned rem;
      if (cmd.order_id.transient || slot >= slots || !orders[slot].valid ||
          orders[slot].gen != cmd.order_id.gen) begin
        reject(cmd, RSN_UNKNOWN_ORDER);
        return;
      end
      o = orders[slot];
      if (o.session != cmd.session && !(cmd.priv_firm && cmd.firm == o.firm)) begin
        reject(cmd, RSN_NOT_OWNER);
        return;
      end
      if (cmd.op == CMD_REPLACE && o.instr != cmd.local_instr) begin
        reject(cmd, RSN_INSTRUMENT_MISMATCH);
        return;
      end
      if (cmd.op == CMD_REPLACE && cmd.quantity != 0 && cmd.post_only && crosses(
              o.instr, o.side, cmd.level, cmd.match
          )) begin
        reject(cmd, RSN_POST_ONLY);
        return;
      end
      if (cmd.op == CMD_CANCEL || cmd.quantity == 0) begin
        emit_order(EVT_CANCELLED, CXL_REQUESTED, o.side, table_instrument[o.instr], o.session,
                   cmd.order_id, o.open, cmd.client_id);
        cancelled_qty += o.open;
        remove_order(slot);
        release_slot(slot, o.gen);
        emit_level(o.instr, o.side, o.level);
        return;
      end
      emit_order(EVT_REPLACED, 0, o.side, cmd.instrument, o.session, cmd.order_id, cmd.quantity,
                 cmd.client_id);
      if (cmd.level == o.level && cmd.quantity < o.open) begin
        replaced_down += o.open - cmd.quantity;
        orders[slot].open = cmd.quantity;
        if (orders[slot].visible > cmd.quantity) orders[slot].visible = cmd.quantity;
        emit_level(o.instr, o.side, o.level);
        return;
      end
      replaced_down += o.open;
      replaced_up += cmd.quantity;
      remove_order(slot);
      emit_level(o.instr, o.side, o.level);
      rem  = cmd.quantity;
      stop = 0;
      if (crosses(o.instr, o.side, cmd.level, cmd.match)) begin
        rem = sweep(
            o.instr,
            o.side,
            cmd.level,
            cmd.quantity,
            cmd.stp,
            o.session,
            o.firm,
            cmd.order_id,
            cmd.client_id,
            stop
        );
      end
      finish_aggressor(o.instr, o.side, cmd.level, rem, stop, TIF_REST, o.session, o.firm,
                       o.display, slot, o.gen, cmd.order_id, cmd.client_id, cmd.instrument);
    endfunction

    // Slots are scanned in ascending order
    function void mass_cancel(lane_cmd_t cmd);
      for (int unsigned slot = 0; slot < slots; slot++) begin
        order_t o = orders[slot];
        bit by_session = cmd.kill || cmd.mass_scope == SCOPE_SESSION;
        if (!o.valid) continue;
        if (by_session ? (o.session != cmd.mass_target) : (o.firm != cmd.mass_target)) continue;
        emit_order(EVT_CANCELLED, cmd.kill ? CXL_KILL : CXL_MASS, o.side, table_instrument[o.instr],
                   o.session, slot_id(slot, o.gen), o.open, '0);
        cancelled_qty += o.open;
        remove_order(slot);
        release_slot(slot, o.gen);
        emit_level(o.instr, o.side, o.level);
      end
    endfunction

    // ------------------------------------------------------------------------
    // Uncross
    // ------------------------------------------------------------------------

    // Open quantity of one level, shown and hidden
    function longint unsigned level_open(int unsigned instr, bit side, int unsigned level);
      longint unsigned sum = 0;
      int k = key(instr, side, level);
      if (!book.exists(k)) return 0;
      for (int i = 0; i < book[k].size(); i++) sum += orders[book[k][i]].open;
      return sum;
    endfunction

    // Price by maximum volume, minimum imbalance, nearest reference, lower
    // price. Returns the volume, 0 when the book does not cross.
    function longint unsigned uncross_price(int unsigned instr, longint base, longint reference,
                                            output int unsigned price_level,
                                            output longint unsigned imbalance, output bit surplus);
      longint unsigned bid_open[256];
      longint unsigned ask_open[256];
      longint unsigned best_volume = 0;
      longint unsigned best_imbalance = 0;
      longint best_distance = 0;
      price_level = 0;
      imbalance = 0;
      surplus = 0;
      for (int p = 0; p < 256; p++) begin
        bid_open[p] = level_open(instr, SIDE_BUY, p);
        ask_open[p] = level_open(instr, SIDE_SELL, p);
      end
      for (int p = 0; p < 256; p++) begin
        longint unsigned demand = 0;
        longint unsigned supply = 0;
        longint unsigned volume;
        longint unsigned gap;
        longint distance = base + p - reference;
        if (distance < 0) distance = -distance;
        for (int q = p; q < 256; q++) demand += bid_open[q];
        for (int q = 0; q <= p; q++) supply += ask_open[q];
        volume = (demand < supply) ? demand : supply;
        gap = (demand > supply) ? demand - supply : supply - demand;
        if (volume == 0) continue;
        if (volume > best_volume || (volume == best_volume && (gap < best_imbalance ||
            (gap == best_imbalance && distance < best_distance)))) begin
          best_volume = volume;
          best_imbalance = gap;
          best_distance = distance;
          price_level = p;
          surplus = supply > demand;
        end
      end
      imbalance = best_imbalance;
      return best_volume;
    endfunction

    function void uncross(lane_cmd_t cmd);
      int unsigned instr = cmd.local_instr;
      int unsigned level;
      longint unsigned imbalance;
      bit surplus;
      longint unsigned volume;
      longint unsigned left;
      int unsigned bid_level = 0;
      int unsigned ask_level = 0;
      event_t e = blank();
      volume = uncross_price(instr, longint'($signed(cmd.base)), longint'($signed(cmd.ref_price)),
                             level, imbalance, surplus);
      e.kind = EVT_AUCTION;
      e.instrument = cmd.instrument;
      if (volume == 0) begin
        e.price = cmd.ref_price;
        out.push_back(e);
        return;
      end
      e.price = cmd.base + PRICE_W'(level);
      e.quantity = TOTAL_W'(volume);
      e.side = surplus;
      e.client_id = CLIENT_ID_W'(imbalance);
      out.push_back(e);

      // Allocation in price-time priority, head against head
      left = volume;
      while (left > 0) begin
        int unsigned bid_slot;
        int unsigned ask_slot;
        int unsigned q;
        bit bid_empty = 0;
        bit ask_empty = 0;
        event_t f = blank();
        if (!best(instr, SIDE_BUY, bid_level) || !best(instr, SIDE_SELL, ask_level)) begin
          $error("model: uncross volume left with an empty side");
          return;
        end
        bid_slot = book[key(instr, SIDE_BUY, bid_level)][0];
        ask_slot = book[key(instr, SIDE_SELL, ask_level)][0];
        q = orders[bid_slot].visible;
        if (orders[ask_slot].visible < q) q = orders[ask_slot].visible;
        if (left < q) q = int'(left);
        left -= q;
        orders[bid_slot].visible -= q;
        orders[bid_slot].open -= q;
        orders[ask_slot].visible -= q;
        orders[ask_slot].open -= q;
        filled_qty += 2 * q;
        f.kind = EVT_FILL;
        f.auction = 1'b1;
        f.side = SIDE_BUY;
        f.instrument = cmd.instrument;
        f.session = SESSION_W'(orders[bid_slot].session);
        f.order_id = slot_id(bid_slot, orders[bid_slot].gen);
        f.quantity = TOTAL_W'(q);
        f.leaves = QTY_W'(orders[bid_slot].open);
        f.price = cmd.base + PRICE_W'(level);
        f.contra_session = SESSION_W'(orders[ask_slot].session);
        f.contra_order_id = slot_id(ask_slot, orders[ask_slot].gen);
        f.contra_leaves = QTY_W'(orders[ask_slot].open);
        out.push_back(f);
        bid_empty = settle_head(bid_slot);
        ask_empty = settle_head(ask_slot);
        if (bid_empty) emit_level(instr, SIDE_BUY, bid_level);
        if (ask_empty) emit_level(instr, SIDE_SELL, ask_level);
      end
      if (level_exists(instr, SIDE_BUY, bid_level)) emit_level(instr, SIDE_BUY, bid_level);
      if (level_exists(instr, SIDE_SELL, ask_level)) emit_level(instr, SIDE_SELL, ask_level);
    endfunction

    // A filled head leaves, and a used-up iceberg shows again at the tail.
    // Returns 1 when its level is left empty.
    function bit settle_head(int unsigned slot);
      order_t o = orders[slot];
      int k = key(o.instr, o.side, o.level);
      if (o.open == 0) begin
        remove_order(slot);
        release_slot(slot, o.gen);
        return !book.exists(k);
      end
      if (o.visible == 0) begin
        orders[slot].visible = (o.display < o.open) ? o.display : o.open;
        void'(book[k].pop_front());
        book[k].push_back(slot);
      end
      return 0;
    endfunction

  endclass

endpackage
