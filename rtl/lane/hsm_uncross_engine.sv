// ============================================================================
// hsm_uncross_engine.sv : uncross engine steps and book requests
// ============================================================================

module hsm_uncross_engine
  import hsm_pkg::*;
  import hsm_lane_pkg::*;
  import hsm_uncross_pkg::*;
#(
    parameter int LANE = 0
) (
    hsm_uncross_if.engine port,
    hsm_store_if.matcher store,
    hsm_ladder_if.matcher ladder,
    input logic [QTY_W-1:0] alone_refresh[2],
    input logic [LEVEL_W-1:0] best_bid,
    input logic [LEVEL_W-1:0] best_offer,
    input logic crossed,
    input logic empty_act,
    input logic empty_side,
    input logic fill_go,
    input logic [QTY_W-1:0] fill_qty,
    input logic [QTY_W-1:0] fill_refresh[2],
    input logic [TOTAL_W-1:0] fill_visible[2],
    input logic first,
    input logic [3:0] gather_mask,
    input logic [QUAD_INDEX_W-1:0] gather_quad,
    input logic gather_read,
    input logic gather_side,
    input logic [1:0] head_loaded,
    input logic [TOTAL_W-1:0] imbalance,
    input logic leave_act,
    input logic [TOTAL_W-1:0] left,
    input logic left_done,
    input logic [1:0] level_live,
    input logic level_read,
    input logic level_read_side,
    input logic [SLOT_W-1:0] move_next,
    input logic [SLOT_W-1:0] move_tail,
    input logic [1:0] need_head,
    input logic [1:0] need_level,
    input logic [PRICE_W-1:0] price,
    input logic [LEVEL_W-1:0] price_level,
    input logic record_read,
    input logic [SLOT_W-1:0] record_slot,
    input logic signed [REF_W-1:0] ref_level,
    input logic [REF_LOW_W:0] ref_low,
    input logic [QTY_W-1:0] refresh[2],
    input logic result_valid,
    input logic [QTY_W-1:0] shown_add[2],
    input logic [TOTAL_W-1:0] shown_hidden[2],
    input logic [1:0] shown_pend,
    input logic [TOTAL_W-1:0] shown_visible[2],
    input level_t side_entry[2],
    input logic [LEVEL_W-1:0] side_level[2],
    input record_t side_rec[2],
    input logic side_sel,
    input logic [SLOT_W-1:0] side_slot[2],
    input state_e state,
    input logic surplus,
    input logic [1:0] tail,
    input logic [1:0] used,
    input logic [TOTAL_W-1:0] volume,
    input logic [1:0] whole,
    output logic bid_load,
    output logic engine_clear,
    output logic engine_read,
    output logic [SLOT_W-1:0] engine_slot,
    output logic [1:0] entry_load,
    output logic [1:0] head_load,
    output logic [1:0] head_loaded_n,
    output logic left_done_n,
    output logic left_load,
    output logic [TOTAL_W-1:0] left_n,
    output logic [1:0] level_live_n,
    output logic [1:0] level_load,
    output logic move_load,
    output logic [SLOT_W-1:0] move_next_n,
    output logic [SLOT_W-1:0] move_tail_n,
    output logic [1:0] need_head_n,
    output logic [1:0] need_level_n,
    output logic offer_load,
    output logic price_load,
    output logic [PRICE_W-1:0] price_n,
    output logic [1:0] rec_load,
    output logic signed [REF_W-1:0] ref_level_n,
    output logic ref_load,
    output logic ref_low_load,
    output logic [REF_LOW_W:0] ref_low_n,
    output logic [1:0] refresh_load,
    output logic [QTY_W-1:0] refresh_n[2],
    output logic result_load,
    output logic search_start,
    output logic [QTY_W-1:0] shown_add_n[2],
    output logic [1:0] shown_load,
    output logic [1:0] shown_pend_n,
    output level_t side_entry_n[2],
    output logic [LEVEL_W-1:0] side_level_n[2],
    output record_t side_rec_n[2],
    output logic side_sel_n,
    output logic [SLOT_W-1:0] side_slot_n[2],
    output logic [1:0] slot_load,
    output state_e state_n,
    output logic [1:0] tail_n,
    output logic [1:0] used_n,
    output logic [1:0] whole_n
);

  localparam logic [LANE_W-1:0] LANE_ID = LANE_W'(LANE);

  record_t                     rd;
  level_t                      lv;
  logic    [LOCAL_INSTR_W-1:0] instr;

  assign rd = store.read_record;
  assign lv = ladder.read_entry;
  assign instr = port.cmd.local_instr;

  function automatic order_id_t slot_id(logic [SLOT_W-1:0] slot, logic [GEN_W-1:0] gen);
    return '{transient: 1'b0, lane: LANE_ID, slot: slot, gen: gen};
  endfunction

  // A side's action ends a step. The engine then goes on to the offer's
  // action, to the end, or reads what the next fill still lacks.
  logic              act;
  logic              act_side;
  logic              step_done;
  logic              step_side;
  logic              step_follow;
  logic [SLOT_W-1:0] step_slot;
  logic              fetch;
  logic [       1:0] fetch_mask;
  logic [       1:0] fetch_level;
  logic [       1:0] fetch_head;
  logic              compare;
  logic [ QTY_W-1:0] bid_visible;
  logic [ QTY_W-1:0] offer_visible;

  always_comb begin
    state_n                = state;
    ref_level_n            = ref_level;
    ref_low_n              = ref_low;
    price_n                = price;
    left_n                 = left;
    left_done_n            = left_done;
    side_sel_n             = side_sel;
    move_tail_n            = move_tail;
    move_next_n            = move_next;
    side_level_n           = side_level;
    side_entry_n           = side_entry;
    side_rec_n             = side_rec;
    side_slot_n            = side_slot;
    whole_n                = whole;
    tail_n                 = tail;
    refresh_n              = refresh;
    used_n                 = used;
    head_loaded_n          = head_loaded;
    level_live_n           = level_live;
    need_level_n           = need_level;
    need_head_n            = need_head;

    ref_low_load           = 1'b0;
    ref_load               = 1'b0;
    result_load            = 1'b0;
    price_load             = 1'b0;
    left_load              = 1'b0;
    move_load              = 1'b0;
    level_load             = '0;
    entry_load             = '0;
    rec_load               = '0;
    slot_load              = '0;
    head_load              = '0;
    refresh_load           = '0;
    shown_add_n            = shown_add;
    shown_pend_n           = '0;
    shown_load             = '0;

    search_start           = 1'b0;
    offer_load             = 1'b0;
    bid_load               = 1'b0;
    act                    = 1'b0;
    act_side               = side_sel;
    step_done              = 1'b0;
    step_side              = side_sel;
    step_follow            = 1'b0;
    step_slot              = side_rec[side_sel].next;
    fetch                  = 1'b0;
    fetch_mask             = 2'b11;
    compare                = 1'b0;
    bid_visible            = side_rec[BID].visible;
    offer_visible          = side_rec[OFFER].visible;

    port.emit              = 1'b0;
    port.evt               = '0;

    store.read             = 1'b0;
    store.read_slot        = side_entry[side_sel].head;
    store.flag_read        = 1'b0;
    store.flag_slot        = side_slot[side_sel];
    store.write            = 1'b0;
    store.write_slot       = side_slot[side_sel];
    store.write_mask       = SLICE_QTY;
    store.write_record     = side_rec[side_sel];
    store.valid_set        = 1'b0;
    store.valid_set_slot   = side_slot[side_sel];
    store.valid_clear      = 1'b0;
    store.valid_clear_slot = side_slot[side_sel];
    store.alloc_take       = 1'b0;
    store.free_push        = 1'b0;
    store.free_entry       = '{slot: side_slot[side_sel], gen: side_rec[side_sel].gen + 1'b1};
    store.transient_take   = 1'b0;
    store.scan_read        = 1'b0;
    store.scan_row         = '0;
    store.quad_read        = 1'b0;
    store.quad_base        = '0;
    store.quad_mask        = '0;

    ladder.read            = 1'b0;
    ladder.read_occupied   = 1'b0;
    ladder.read_instr      = instr;
    ladder.read_side       = side_sel;
    ladder.read_level      = side_level[side_sel];
    ladder.write           = 1'b0;
    ladder.write_instr     = instr;
    ladder.write_side      = side_sel;
    ladder.write_level     = side_level[side_sel];
    ladder.write_entry     = side_entry[side_sel];
    ladder.quad_read       = gather_read;
    ladder.quad_mask       = gather_mask;
    ladder.quad_instr      = instr;
    ladder.quad_side       = gather_side;
    for (int b = 0; b < 4; b++) begin
      ladder.quad_level[b] = {gather_quad, 2'(b)};
    end
    ladder.row_read         = 1'b0;
    ladder.row_instr        = instr;
    ladder.row_side         = empty_side;
    ladder.row_level        = side_level[empty_side];
    ladder.bit_write        = 1'b0;
    ladder.bit_value        = 1'b0;
    ladder.bit_instr        = instr;
    ladder.bit_side         = empty_side;
    ladder.bit_level        = side_level[empty_side];
    ladder.best_instr       = instr;
    ladder.best_write       = 1'b0;
    ladder.best_write_instr = instr;
    ladder.best_write_side  = side_sel;
    ladder.best_write_value = '{ladder.row_found, ladder.row_found_level};
    ladder.table_read       = 1'b0;
    ladder.table_instr      = instr;

    for (int s = 0; s < 2; s++) begin
      if (shown_pend[s]) begin
        side_entry_n[s].visible = shown_visible[s];
        side_entry_n[s].hidden  = shown_hidden[s];
        entry_load[s]           = 1'b1;
      end
    end

    case (state)

      // ----------------------------------------------------------------------
      // Occupancy rows and price search
      // ----------------------------------------------------------------------

      S_ROW_OFFER: begin
        ladder.row_read = 1'b1;
        ladder.row_side = SIDE_SELL;
        ladder.row_level = '0;
        ref_low_n = {1'b0, port.cmd.ref_price[REF_LOW_W-1:0]} -
            {1'b0, port.cmd.base[REF_LOW_W-1:0]};
        ref_low_load = 1'b1;
        state_n = S_ROW_BID;
      end

      S_ROW_BID: begin
        ref_level_n = {
          REF_HIGH_W'($signed(
              port.cmd.ref_price[PRICE_W-1:REF_LOW_W]
          )) - REF_HIGH_W'($signed(
              port.cmd.base[PRICE_W-1:REF_LOW_W]
          )) - REF_HIGH_W'(ref_low[REF_LOW_W]),
          ref_low[REF_LOW_W-1:0]
        };
        ref_load = 1'b1;
        offer_load = 1'b1;
        ladder.row_read = 1'b1;
        ladder.row_side = SIDE_BUY;
        ladder.row_level = '0;
        state_n = S_START;
      end

      S_START: begin
        bid_load     = 1'b1;
        search_start = 1'b1;
        state_n      = S_SEARCH;
      end

      S_SEARCH: begin
        if (result_valid) begin
          result_load = 1'b1;
          state_n     = S_PRICE;
        end
      end

      // Both sides hold orders when the book crosses, so both best prices
      // are valid here
      S_PRICE: begin
        price_n = crossed ? port.cmd.base + PRICE_W'(price_level) : port.cmd.ref_price;
        price_load = 1'b1;
        side_level_n[BID] = best_bid;
        side_level_n[OFFER] = best_offer;
        level_load = 2'b11;
        need_level_n = {crossed, crossed};
        need_head_n = '0;
        head_loaded_n = '0;
        level_live_n = '0;
        used_n = '0;
        left_n = volume[TOTAL_W-1:0];
        left_load = 1'b1;
        left_done_n = 1'b0;
        state_n = S_REPORT;
      end

      // The best bid level is read beside the auction event
      S_REPORT: begin
        if (port.go) begin
          port.emit = 1'b1;
          port.evt.kind = EVT_AUCTION;
          port.evt.instrument = port.cmd.instrument;
          port.evt.price = price;
          if (crossed) begin
            port.evt.side = surplus;
            port.evt.quantity = volume[TOTAL_W-1:0];
            port.evt.client_id = CLIENT_ID_W'(imbalance[TOTAL_W-1:0]);
            side_sel_n = 1'(BID);
            state_n = S_LEVEL;
          end else begin
            state_n = S_DONE;
          end
        end
      end

      // ----------------------------------------------------------------------
      // Loading the heads of the levels
      // ----------------------------------------------------------------------

      S_NEXT: begin
        fetch = 1'b1;
      end

      S_LEVEL: begin
        side_entry_n[side_sel] = lv;
        entry_load[side_sel]   = 1'b1;
        need_level_n[side_sel] = 1'b0;
        level_live_n[side_sel] = 1'b1;
        need_head_n[side_sel]  = 1'b0;
        store.read             = 1'b1;
        side_slot_n[side_sel]  = lv.head;
        slot_load[side_sel]    = 1'b1;
        state_n                = S_RECORD;
      end

      // The other side's level or head is read at once when it is missing
      S_RECORD: begin
        side_rec_n[side_sel]    = rd;
        rec_load[side_sel]      = 1'b1;
        head_load[side_sel]     = 1'b1;
        whole_n[side_sel]       = rd.open == rd.visible;
        tail_n[side_sel]        = rd.next == side_slot[side_sel];
        head_loaded_n[side_sel] = 1'b1;
        need_head_n[side_sel]   = 1'b0;
        if (need_level[!side_sel] || need_head[!side_sel]) begin
          fetch      = 1'b1;
          fetch_mask = side_sel ? 2'b01 : 2'b10;
        end else begin
          compare = 1'b1;
          if (side_sel == SIDE_BUY) begin
            bid_visible = rd.visible;
          end else begin
            offer_visible = rd.visible;
          end
        end
      end

      // ----------------------------------------------------------------------
      // One fill between the two heads
      // ----------------------------------------------------------------------

      // A head that leaves, or whose level empties, takes its action here
      S_FILL: begin
        if (fill_go) begin
          port.emit                = 1'b1;
          port.evt.kind            = EVT_FILL;
          port.evt.auction         = 1'b1;
          port.evt.side            = SIDE_BUY;
          port.evt.instrument      = port.cmd.instrument;
          port.evt.session         = side_rec[BID].session;
          port.evt.order_id        = slot_id(side_slot[BID], side_rec[BID].gen);
          port.evt.quantity        = TOTAL_W'(fill_qty);
          port.evt.leaves          = side_rec[BID].open - fill_qty;
          port.evt.price           = price;
          port.evt.contra_session  = side_rec[OFFER].session;
          port.evt.contra_order_id = slot_id(side_slot[OFFER], side_rec[OFFER].gen);
          port.evt.contra_leaves   = side_rec[OFFER].open - fill_qty;

          for (int s = 0; s < 2; s++) begin
            side_rec_n[s].visible   = side_rec[s].visible - fill_qty;
            side_rec_n[s].open      = side_rec[s].open - fill_qty;
            side_entry_n[s].visible = fill_visible[s];
          end
          rec_load   = 2'b11;
          entry_load = 2'b11;
          left_n     = total_minus(left, fill_qty);
          left_load  = 1'b1;

          // A fill leaves the hidden part alone, so the next shown part is
          // taken here from the held record rather than from the RAM word
          for (int s = 0; s < 2; s++) begin
            refresh_n[s] = fill_refresh[s];
          end
          refresh_load = 2'b11;

          side_sel_n   = first;
          if (used == '0) begin
            side_sel_n = 1'(BID);
            state_n    = S_END;
          end else if (whole[first]) begin
            act      = 1'b1;
            act_side = first;
          end else begin
            state_n = S_ACT;
          end
        end
      end

      S_ACT: begin
        if (port.go) begin
          act = 1'b1;
        end
      end

      S_MOVE_TAIL: begin
        if (port.go) begin
          store.write             = 1'b1;
          store.write_slot        = move_tail;
          store.write_mask        = SLICE_NEXT;
          store.write_record.next = side_slot[side_sel];
          state_n                 = S_MOVE_NEXT;
        end
      end

      S_MOVE_NEXT: begin
        if (port.go) begin
          store.write             = 1'b1;
          store.write_slot        = move_next;
          store.write_mask        = SLICE_PREV;
          store.write_record      = '0;
          store.write_record.prev = move_next;
          step_done               = 1'b1;
          step_follow             = 1'b1;
          step_slot               = move_next;
        end
      end

      // The row search of the emptied level gives the new best price and the
      // next level of the side
      S_EMPTY: begin
        if (port.go) begin
          port.emit = 1'b1;
          port.evt = level_event(side_sel, port.cmd.instrument,
                                 port.cmd.base + PRICE_W'(side_level[side_sel]), '0);
          ladder.best_write = 1'b1;
          level_live_n[side_sel] = 1'b0;
          head_loaded_n[side_sel] = 1'b0;
          if (!left_done) begin
            side_level_n[side_sel] = ladder.row_found_level;
            level_load[side_sel]   = 1'b1;
            need_level_n[side_sel] = 1'b1;
          end
          step_done = 1'b1;
        end
      end

      // ----------------------------------------------------------------------
      // Last level of each side, bid first
      // ----------------------------------------------------------------------

      S_END: begin
        if (fill_go) begin
          if (level_live[side_sel]) begin
            ladder.write = 1'b1;
            store.write = head_loaded[side_sel];
            port.emit = 1'b1;
            port.evt = level_event(
              side_sel,
              port.cmd.instrument,
              port.cmd.base + PRICE_W'(side_level[side_sel]),
              side_entry[side_sel].visible
            );
          end
          side_sel_n = 1'(OFFER);
          if (side_sel == 1'(OFFER)) begin
            state_n = S_DONE;
          end
        end
      end

      S_DONE: begin
        state_n = S_IDLE;
      end

      default: begin
      end
    endcase

    // ------------------------------------------------------------------------
    // Offer action beside an emptied bid level
    // ------------------------------------------------------------------------

    // The bid's level event leaves the record and bitmap ports free, so an
    // offer head that leaves or empties its level acts in the same cycle
    if (step_done && (state == S_EMPTY) && (side_sel == 1'(BID)) && used[OFFER] && whole[OFFER])
        begin
      step_done = 1'b0;
      act       = 1'b1;
      act_side  = 1'(OFFER);
    end

    // ------------------------------------------------------------------------
    // Action of a used-up head
    // ------------------------------------------------------------------------

    if (act) begin
      side_sel_n = act_side;
      case (action_of(
          whole[act_side], tail[act_side]
      ))
        // Unlinked from a level that keeps other orders
        A_REMOVE: begin
          store.write = 1'b1;
          store.write_slot = side_rec[act_side].next;
          store.write_mask = SLICE_PREV;
          store.write_record = '0;
          store.write_record.prev = side_rec[act_side].next;
          store.valid_clear = 1'b1;
          side_entry_n[act_side].head = side_rec[act_side].next;
          entry_load[act_side] = 1'b1;
          head_loaded_n[act_side] = 1'b0;
          step_done = 1'b1;
          step_side = act_side;
          step_follow = 1'b1;
          step_slot = side_rec[act_side].next;
        end

        A_EMPTY: begin
          store.valid_clear = 1'b1;
          state_n = S_EMPTY;
        end

        // An iceberg alone at its level shows its next part in place
        A_ALONE: begin
          side_rec_n[act_side].visible = refresh[act_side];
          rec_load[act_side] = 1'b1;
          shown_add_n[act_side] = refresh[act_side];
          shown_pend_n[act_side] = 1'b1;
          shown_load[act_side] = 1'b1;
          whole_n[act_side] = side_rec[act_side].open == refresh[act_side];
          refresh_n[act_side] = alone_refresh[act_side];
          head_load[act_side] = 1'b1;
          refresh_load[act_side] = 1'b1;
          step_done = 1'b1;
          step_side = act_side;
        end

        // Iceberg refresh at the back of the level, three record writes
        default: begin
          store.write = 1'b1;
          store.write_slot = side_slot[act_side];
          store.write_mask = SLICE_QTY | SLICE_PREV | SLICE_NEXT;
          store.write_record = side_rec[act_side];
          store.write_record.visible = refresh[act_side];
          store.write_record.prev = side_entry[act_side].tail;
          store.write_record.next = side_slot[act_side];
          side_entry_n[act_side].head = side_rec[act_side].next;
          side_entry_n[act_side].tail = side_slot[act_side];
          entry_load[act_side] = 1'b1;
          shown_add_n[act_side] = refresh[act_side];
          shown_pend_n[act_side] = 1'b1;
          shown_load[act_side] = 1'b1;
          head_loaded_n[act_side] = 1'b0;
          move_tail_n = side_entry[act_side].tail;
          move_next_n = side_rec[act_side].next;
          move_load = 1'b1;
          state_n = S_MOVE_TAIL;
        end
      endcase
    end

    // ------------------------------------------------------------------------
    // Step end: the offer's action, the end, or the reads the next fill lacks
    // ------------------------------------------------------------------------

    // Only flags and addresses held in flops start a read here. A level that
    // an emptied step has just found waits one cycle in S_NEXT.
    if (step_done) begin
      if ((step_side == 1'(BID)) && used[OFFER]) begin
        if (step_follow) begin
          need_head_n[BID] = !left_done_n;
        end
        side_sel_n = 1'(OFFER);
        state_n    = S_ACT;
      end else if (left_done_n) begin
        side_sel_n = 1'(BID);
        state_n    = S_END;
      end else if (need_level[!step_side] || need_head[!step_side]) begin
        if (step_follow) begin
          need_head_n[step_side] = 1'b1;
        end
        fetch      = 1'b1;
        fetch_mask = step_side ? 2'b01 : 2'b10;
      end else if (step_follow) begin
        store.read             = 1'b1;
        store.read_slot        = step_slot;
        side_slot_n[step_side] = step_slot;
        slot_load[step_side]   = 1'b1;
        side_sel_n             = step_side;
        state_n                = S_RECORD;
      end else if (need_level_n[step_side]) begin
        state_n = S_NEXT;
      end else begin
        compare       = 1'b1;
        bid_visible   = side_rec_n[BID].visible;
        offer_visible = side_rec_n[OFFER].visible;
      end
    end

    // ------------------------------------------------------------------------
    // Level or head read of a side that lacks one, levels first
    // ------------------------------------------------------------------------

    fetch_level = need_level & fetch_mask;
    fetch_head  = need_head & fetch_mask;

    if (fetch) begin
      if (fetch_level != '0) begin
        side_sel_n = !fetch_level[BID];
        state_n    = S_LEVEL;
      end else if (fetch_head != '0) begin
        side_sel_n                    = !fetch_head[BID];
        store.read                    = 1'b1;
        store.read_slot               = side_entry[!fetch_head[BID]].head;
        side_slot_n[!fetch_head[BID]] = side_entry[!fetch_head[BID]].head;
        slot_load[!fetch_head[BID]]   = 1'b1;
        state_n                       = S_RECORD;
      end else begin
        compare = 1'b1;
      end
    end

    // ------------------------------------------------------------------------
    // Which heads the next fill uses up
    // ------------------------------------------------------------------------

    if (compare) begin
      used_n[BID] = (bid_visible <= offer_visible) && (TOTAL_W'(bid_visible) <= left);
      used_n[OFFER] = (offer_visible <= bid_visible) && (TOTAL_W'(offer_visible) <= left);
      left_done_n = (left <= TOTAL_W'(bid_visible)) && (left <= TOTAL_W'(offer_visible));
      state_n = S_FILL;
    end

    ladder.read       = level_read;
    ladder.read_side  = level_read_side;
    ladder.read_level = side_level[level_read_side];

    engine_read       = store.read;
    engine_slot       = store.read_slot;
    store.read        = record_read;
    store.read_slot   = record_slot;

    if (empty_act) begin
      ladder.bit_write = 1'b1;
      ladder.row_read  = 1'b1;
    end

    engine_clear           = store.valid_clear;
    store.valid_clear      = leave_act;
    store.valid_clear_slot = side_slot[empty_side];
    store.free_push        = leave_act;
    store.free_entry       = '{slot: side_slot[empty_side], gen: side_rec[empty_side].gen + 1'b1};
  end

endmodule
