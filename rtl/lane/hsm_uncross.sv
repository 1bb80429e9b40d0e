// ============================================================================
// hsm_uncross.sv : opening uncross of one instrument
// ============================================================================

module hsm_uncross
  import hsm_pkg::*;
  import hsm_lane_pkg::*;
  import hsm_uncross_pkg::*;
#(
    parameter int LANE = 0
) (
    input logic                 clk,
    input logic                 rst_n,
          hsm_uncross_if.engine port,
          hsm_store_if.matcher  store,
          hsm_ladder_if.matcher ladder
);

  state_e state, state_n;

  // ==========================================================================
  // Registers
  // ==========================================================================

  logic signed [REF_W-1:0] ref_level, ref_level_n;
  logic [REF_LOW_W:0] ref_low, ref_low_n;
  logic crossed;
  logic [LEVEL_W-1:0] price_level;
  logic [CUM_W-1:0] volume;
  logic [CUM_W-1:0] imbalance;
  logic surplus;
  logic [PRICE_W-1:0] price, price_n;
  logic [TOTAL_W-1:0] left, left_n;
  logic left_done, left_done_n;
  logic side_sel, side_sel_n;
  logic [SLOT_W-1:0] move_tail, move_tail_n;
  logic [SLOT_W-1:0] move_next, move_next_n;
  logic [LEVEL_W-1:0] best_bid;
  logic [LEVEL_W-1:0] best_offer;

  // One set a side, bid first
  logic [LEVEL_W-1:0] side_level[2], side_level_n[2];
  level_t side_entry[2], side_entry_n[2];
  record_t side_rec[2], side_rec_n[2];
  logic [SLOT_W-1:0] side_slot[2], side_slot_n[2];
  logic [1:0] whole, whole_n;
  logic [1:0] tail, tail_n;
  logic [QTY_W-1:0] refresh[2], refresh_n[2];
  logic [1:0] used, used_n;
  logic [1:0] head_loaded, head_loaded_n;
  logic [1:0] level_live, level_live_n;
  logic [1:0] need_level, need_level_n;
  logic [1:0] need_head, need_head_n;

  // ==========================================================================
  // Price search
  // ==========================================================================

  logic                               search_start;
  logic                               offer_load;
  logic                               bid_load;
  logic                               gather_read;
  logic [             3:0]            gather_mask;
  logic                               gather_side;
  logic [QUAD_INDEX_W-1:0]            gather_quad;
  logic                               quad_valid;
  logic                               quad_side;
  logic [QUAD_INDEX_W-1:0]            quad_index;
  logic [             3:0][SUM_W-1:0] quad_total;
  logic                               side_end;
  logic                               quad_ready;
  logic                               gather_idle;
  logic                               search_busy;
  logic                               result_valid;
  logic                               result_cross;
  logic [     LEVEL_W-1:0]            result_level;
  logic [       CUM_W-1:0]            result_volume;
  logic [       CUM_W-1:0]            result_imbalance;
  logic                               result_surplus;

  hsm_uncross_gather u_gather (
      .clk       (clk),
      .rst_n     (rst_n),
      .offer_load(offer_load),
      .bid_load  (bid_load),
      .row_bits  (ladder.row_bits),
      .read      (gather_read),
      .read_mask (gather_mask),
      .read_side (gather_side),
      .read_quad (gather_quad),
      .entries   (ladder.quad_entries),
      .quad_valid(quad_valid),
      .quad_side (quad_side),
      .quad_index(quad_index),
      .quad_total(quad_total),
      .side_end  (side_end),
      .quad_ready(quad_ready),
      .idle      (gather_idle)
  );

  hsm_auction #(
      .LEVELS(NUM_LEVELS),
      .CUM_W (CUM_W)
  ) u_auction (
      .clk         (clk),
      .rst_n       (rst_n),
      .start       (search_start),
      .ref_level   (ref_level),
      .quad_valid  (quad_valid),
      .quad_side   (quad_side),
      .quad_index  (quad_index),
      .quad_total  (quad_total),
      .side_end    (side_end),
      .quad_ready  (quad_ready),
      .busy        (search_busy),
      .result_valid(result_valid),
      .crossed     (result_cross),
      .price_level (result_level),
      .volume      (result_volume),
      .imbalance   (result_imbalance),
      .surplus_side(result_surplus)
  );

  // ==========================================================================
  // Helpers
  // ==========================================================================

  logic [QTY_W-1:0] fill_qty;
  logic first;

  // A fill takes the smaller shown part, or the volume left when that is
  // smaller still, which then fits in a quantity
  assign fill_qty = used[BID] ? side_rec[BID].visible :
      used[OFFER] ? side_rec[OFFER].visible : left[QTY_W-1:0];
  assign first = !used[BID];

  // Load enables of the wide registers
  logic              ref_low_load;
  logic              ref_load;
  logic              result_load;
  logic              price_load;
  logic              left_load;
  logic              move_load;
  logic [       1:0] level_load;
  logic [       1:0] entry_load;
  logic [       1:0] rec_load;
  logic [       1:0] slot_load;
  logic [       1:0] head_load;
  logic [       1:0] refresh_load;

  // Book requests decoded from flops, and the engine's own for the checker
  logic              level_read;
  logic              level_read_side;
  logic              empty_act;
  logic              empty_side;
  logic              leave_act;
  logic              engine_clear;
  logic              step_owner;
  logic              step_here;
  logic              step_side_here;
  logic              step_follow_here;
  logic              record_read;
  logic              engine_read;
  logic [SLOT_W-1:0] record_slot;
  logic [SLOT_W-1:0] engine_slot;

  // The book mux takes the head slot of S_LEVEL from the level data
  assign port.head_read = state == S_LEVEL;
  assign port.done = state == S_DONE;
  assign port.quiet = state inside {S_IDLE, S_ROW_OFFER};

  // Level totals after a fill or a refresh, formed apart from the engine so
  // that no shared adder waits for its decisions
  logic [TOTAL_W-1:0] fill_visible [2];
  logic [TOTAL_W-1:0] shown_visible[2];
  logic [TOTAL_W-1:0] shown_hidden [2];

  // A refreshed iceberg's new shown part joins the level totals in the
  // cycle after its action, from flops. A fill and the end steps wait for
  // it, which costs a cycle only for an iceberg that shows again alone.
  logic [QTY_W-1:0] shown_add[2], shown_add_n[2];
  logic [1:0] shown_pend, shown_pend_n;
  logic [1:0] shown_load;
  logic fill_go;

  assign fill_go = port.go && (shown_pend == '0);

  // Next shown parts of each head, each with its own subtractor
  logic [QTY_W-1:0] fill_hidden  [2];
  logic [QTY_W-1:0] alone_hidden [2];
  logic [QTY_W-1:0] fill_refresh [2];
  logic [QTY_W-1:0] alone_refresh[2];

  for (genvar s = 0; s < 2; s++) begin : g_part
    assign fill_hidden[s]   = side_rec[s].open - side_rec[s].visible;
    assign alone_hidden[s]  = side_rec[s].open - refresh[s];
    assign fill_refresh[s]  = min_qty(side_rec[s].display, fill_hidden[s]);
    assign alone_refresh[s] = min_qty(side_rec[s].display, alone_hidden[s]);
  end

  always_comb begin
    for (int s = 0; s < 2; s++) begin
      fill_visible[s]  = total_minus(side_entry[s].visible, fill_qty);
      shown_visible[s] = total_plus(side_entry[s].visible, shown_add[s]);
      shown_hidden[s]  = total_minus(side_entry[s].hidden, shown_add[s]);
    end
  end

  // ==========================================================================
  // Engine
  // ==========================================================================

  hsm_uncross_engine #(
      .LANE(LANE)
  ) u_engine (
      .port(port),
      .store(store),
      .ladder(ladder),
      .alone_refresh(alone_refresh),
      .best_bid(best_bid),
      .best_offer(best_offer),
      .crossed(crossed),
      .empty_act(empty_act),
      .empty_side(empty_side),
      .fill_go(fill_go),
      .fill_qty(fill_qty),
      .fill_refresh(fill_refresh),
      .fill_visible(fill_visible),
      .first(first),
      .gather_mask(gather_mask),
      .gather_quad(gather_quad),
      .gather_read(gather_read),
      .gather_side(gather_side),
      .head_loaded(head_loaded),
      .imbalance(imbalance[TOTAL_W-1:0]),
      .leave_act(leave_act),
      .left(left),
      .left_done(left_done),
      .level_live(level_live),
      .level_read(level_read),
      .level_read_side(level_read_side),
      .move_next(move_next),
      .move_tail(move_tail),
      .need_head(need_head),
      .need_level(need_level),
      .price(price),
      .price_level(price_level),
      .record_read(record_read),
      .record_slot(record_slot),
      .ref_level(ref_level),
      .ref_low(ref_low),
      .refresh(refresh),
      .result_valid(result_valid),
      .shown_add(shown_add),
      .shown_hidden(shown_hidden),
      .shown_pend(shown_pend),
      .shown_visible(shown_visible),
      .side_entry(side_entry),
      .side_level(side_level),
      .side_rec(side_rec),
      .side_sel(side_sel),
      .side_slot(side_slot),
      .state(state),
      .surplus(surplus),
      .tail(tail),
      .used(used),
      .volume(volume[TOTAL_W-1:0]),
      .whole(whole),
      .bid_load(bid_load),
      .engine_clear(engine_clear),
      .engine_read(engine_read),
      .engine_slot(engine_slot),
      .entry_load(entry_load),
      .head_load(head_load),
      .head_loaded_n(head_loaded_n),
      .left_done_n(left_done_n),
      .left_load(left_load),
      .left_n(left_n),
      .level_live_n(level_live_n),
      .level_load(level_load),
      .move_load(move_load),
      .move_next_n(move_next_n),
      .move_tail_n(move_tail_n),
      .need_head_n(need_head_n),
      .need_level_n(need_level_n),
      .offer_load(offer_load),
      .price_load(price_load),
      .price_n(price_n),
      .rec_load(rec_load),
      .ref_level_n(ref_level_n),
      .ref_load(ref_load),
      .ref_low_load(ref_low_load),
      .ref_low_n(ref_low_n),
      .refresh_load(refresh_load),
      .refresh_n(refresh_n),
      .result_load(result_load),
      .search_start(search_start),
      .shown_add_n(shown_add_n),
      .shown_load(shown_load),
      .shown_pend_n(shown_pend_n),
      .side_entry_n(side_entry_n),
      .side_level_n(side_level_n),
      .side_rec_n(side_rec_n),
      .side_sel_n(side_sel_n),
      .side_slot_n(side_slot_n),
      .slot_load(slot_load),
      .state_n(state_n),
      .tail_n(tail_n),
      .used_n(used_n),
      .whole_n(whole_n)
  );

  // ==========================================================================
  // Level reads
  // ==========================================================================

  // The read enable selects the bank address, so it is decoded from flops
  // and go alone. It matches every move to S_LEVEL above, which the checker
  // asserts. A step that ends a used-up offer reads the bid level that an
  // earlier step emptied, and no step of a bid reads a level.
  always_comb begin
    level_read = ((state == S_REPORT) && port.go && crossed) ||
        ((state == S_NEXT) && (need_level != '0)) ||
        ((state == S_RECORD) && need_level[!side_sel]) ||
        (port.go && !left_done && (side_sel == 1'(OFFER)) && need_level[BID] &&
         ((state == S_EMPTY) || (state == S_MOVE_NEXT) ||
          ((state == S_ACT) && (whole[OFFER] != tail[OFFER]))));
    level_read_side = (state == S_NEXT) ? !need_level[BID] :
        (state == S_RECORD) ? !side_sel : 1'(BID);
  end

  // The record read address is picked from flops as well, because the
  // banks compare it with their queued writes in the read cycle. A step
  // reads the other side's missing head, or else the head that follows its
  // own. The checker compares it with the address of the engine.
  always_comb begin
    step_owner = (state == S_FILL) ? first :
        ((state == S_EMPTY) && (side_sel == 1'(BID))) ? 1'(OFFER) : side_sel;
    // Steps that end in this cycle, with the side and whether the next head
    // of that side follows
    step_here = ((state == S_FILL) ? fill_go : port.go) &&
        (((state == S_FILL) && (used != '0) && whole[first] && !tail[first]) ||
         ((state == S_ACT) && (whole[side_sel] != tail[side_sel])) ||
         ((state == S_EMPTY) && ((side_sel == 1'(OFFER)) || !used[OFFER] ||
                                 (whole[OFFER] && !tail[OFFER]))) ||
         (state == S_MOVE_NEXT));
    step_side_here = (state == S_FILL) ? first :
        ((state == S_EMPTY) && (side_sel == 1'(BID)) && used[OFFER]) ? 1'(OFFER) : side_sel;
    step_follow_here = (state == S_FILL) || (state == S_MOVE_NEXT) ||
        ((state == S_ACT) && whole[side_sel]) ||
        ((state == S_EMPTY) && (side_sel == 1'(BID)) && used[OFFER]);

    record_read = (state == S_LEVEL) ||
        ((state == S_NEXT) && (need_level == '0) && (need_head != '0)) ||
        ((state == S_RECORD) && !need_level[!side_sel] && need_head[!side_sel]) ||
        (step_here && !left_done && !((step_side_here == 1'(BID)) && used[OFFER]) &&
         !need_level[!step_side_here] && (need_head[!step_side_here] || step_follow_here));

    case (state)
      S_NEXT:   record_slot = side_entry[!need_head[BID]].head;
      S_RECORD: record_slot = side_entry[!side_sel].head;
      default: begin
        if (need_head[!step_owner]) begin
          record_slot = side_entry[!step_owner].head;
        end else if (state == S_MOVE_NEXT) begin
          record_slot = move_next;
        end else begin
          record_slot = side_rec[step_owner].next;
        end
      end
    endcase
  end

  // A head that leaves clears its valid flag and frees its slot, and one
  // whose level it empties also clears its bitmap bit and searches the
  // row, decoded the same way because the row registers take the row read as
  // their enable. It acts in S_FILL, in S_ACT, or beside an emptied bid level.
  always_comb begin
    empty_side = (state == S_FILL) ? first : (state == S_ACT) ? side_sel : 1'(OFFER);
    leave_act = ((state == S_FILL) ? fill_go : port.go) && whole[empty_side] &&
        (((state == S_FILL) && (used != '0)) || (state == S_ACT) ||
         ((state == S_EMPTY) && (side_sel == 1'(BID)) && used[OFFER]));
    empty_act = leave_act && tail[empty_side];
  end

  // ==========================================================================
  // Registers
  // ==========================================================================

  // The best prices are taken beside the engine, whose block also drives
  // the best-price write that the lookup forwards
  always_ff @(posedge clk) begin
    if (result_valid) begin
      best_bid   <= ladder.best_buy.level;
      best_offer <= ladder.best_sell.level;
    end
  end

  // A start is taken beside the engine block, which drives book requests
  // that the matcher's start decision depends on. It comes in S_IDLE, or in
  // S_DONE when the matcher takes an uncross right behind this one.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      state <= S_IDLE;
    end else if (port.start) begin
      state <= S_ROW_OFFER;
    end else if (state != state_n) begin
      state <= state_n;
    end
  end

  // Control flags
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      shown_pend  <= '0;
      left_done   <= 1'b0;
      side_sel    <= 1'b0;
      used        <= '0;
      head_loaded <= '0;
      level_live  <= '0;
      need_level  <= '0;
      need_head   <= '0;
    end else begin
      if (shown_pend != shown_pend_n) begin
        shown_pend <= shown_pend_n;
      end
      if (left_done != left_done_n) begin
        left_done <= left_done_n;
      end
      if (side_sel != side_sel_n) begin
        side_sel <= side_sel_n;
      end
      if (used != used_n) begin
        used <= used_n;
      end
      if (head_loaded != head_loaded_n) begin
        head_loaded <= head_loaded_n;
      end
      if (level_live != level_live_n) begin
        level_live <= level_live_n;
      end
      if (need_level != need_level_n) begin
        need_level <= need_level_n;
      end
      if (need_head != need_head_n) begin
        need_head <= need_head_n;
      end
    end
  end

  // Search result and price
  // The reference difference is split into halves over the two row cycles
  always_ff @(posedge clk) begin
    if (ref_low_load) begin
      ref_low <= ref_low_n;
    end
  end

  always_ff @(posedge clk) begin
    if (ref_load) begin
      ref_level <= ref_level_n;
    end
  end

  always_ff @(posedge clk) begin
    if (result_load) begin
      crossed     <= result_cross;
      price_level <= result_level;
      volume      <= result_volume;
      imbalance   <= result_imbalance;
      surplus     <= result_surplus;
    end
  end

  always_ff @(posedge clk) begin
    if (price_load) begin
      price <= price_n;
    end
  end

  always_ff @(posedge clk) begin
    if (left_load) begin
      left <= left_n;
    end
  end

  always_ff @(posedge clk) begin
    if (move_load) begin
      move_tail <= move_tail_n;
      move_next <= move_next_n;
    end
  end

  // Head records
  // Synthesis splits the record load by field and leaves the quantity
  // fields without a gate, so both records sit behind a gate of their own
  logic rec_clk;

  hsm_clock_gate u_rec_gate (
      .clk      (clk),
      .enable   (rec_load != '0),
      .gated_clk(rec_clk)
  );

  always_ff @(posedge rec_clk) begin
    for (int s = 0; s < 2; s++) begin
      if (rec_load[s]) begin
        side_rec[s] <= side_rec_n[s];
      end
    end
  end

  // Level, head and slot of each side
  for (genvar s = 0; s < 2; s++) begin : g_side
    always_ff @(posedge clk) begin
      if (level_load[s]) begin
        side_level[s] <= side_level_n[s];
      end
    end

    always_ff @(posedge clk) begin
      if (entry_load[s]) begin
        side_entry[s] <= side_entry_n[s];
      end
    end

    always_ff @(posedge clk) begin
      if (slot_load[s]) begin
        side_slot[s] <= side_slot_n[s];
      end
    end

    always_ff @(posedge clk) begin
      if (head_load[s]) begin
        whole[s] <= whole_n[s];
        tail[s]  <= tail_n[s];
      end
    end

    always_ff @(posedge clk) begin
      if (refresh_load[s]) begin
        refresh[s] <= refresh_n[s];
      end
    end

    always_ff @(posedge clk) begin
      if (shown_load[s]) begin
        shown_add[s] <= shown_add_n[s];
      end
    end
  end

  // The auction keeps the full sums, and only their low halves are reported
  logic unused_imbalance;
  assign unused_imbalance = ^imbalance[CUM_W-1:TOTAL_W];

endmodule
