// ============================================================================
// hsm_uncross.sv : opening uncross of one instrument
// ============================================================================

module hsm_uncross
  import hsm_pkg::*;
  import hsm_lane_pkg::*;
#(
    parameter int LANE = 0
) (
    input logic                 clk,
    input logic                 rst_n,
          hsm_uncross_if.engine port,
          hsm_store_if.matcher  store,
          hsm_ladder_if.matcher ladder
);

  localparam int CUM_W = 41;
  localparam int REF_W = 34;
  localparam int SUM_W = TOTAL_W + 1;
  localparam int REF_LOW_W = REF_W / 2;
  localparam int REF_HIGH_W = REF_W - REF_LOW_W;
  localparam logic [LANE_W-1:0] LANE_ID = LANE_W'(LANE);

  // ==========================================================================
  // States
  // ==========================================================================

  typedef enum logic [4:0] {
    S_IDLE,
    S_ROW_OFFER,
    S_ROW_BID,
    S_START,
    S_SEARCH,
    S_PRICE,
    S_REPORT,
    S_NEXT,
    S_LEVEL,
    S_RECORD,
    S_FILL,
    S_ACT,
    S_EMPTY,
    S_MOVE_TAIL,
    S_MOVE_NEXT,
    S_END,
    S_DONE
  } state_e;

  // What happens to a head whose shown part a fill used up
  typedef enum logic [1:0] {
    A_REMOVE,
    A_EMPTY,
    A_ALONE,
    A_MOVE
  } action_e;

  localparam int BID = 0;
  localparam int OFFER = 1;

  state_e state, state_n;

  // ==========================================================================
  // Registers
  // ==========================================================================

  logic signed [REF_W-1:0] ref_level, ref_level_n;
  logic [REF_LOW_W:0] ref_low, ref_low_n;
  logic crossed, crossed_n;
  logic [LEVEL_W-1:0] price_level, price_level_n;
  logic [CUM_W-1:0] volume, volume_n;
  logic [CUM_W-1:0] imbalance, imbalance_n;
  logic surplus, surplus_n;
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

  record_t rd;
  level_t lv;
  logic [LOCAL_INSTR_W-1:0] instr;
  logic [QTY_W-1:0] fill_qty;
  logic first;

  assign rd = store.read_record;
  assign lv = ladder.read_entry;
  assign instr = port.cmd.local_instr;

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

  function automatic action_e action_of(logic is_whole, logic is_tail);
    if (is_whole) begin
      return is_tail ? A_EMPTY : A_REMOVE;
    end
    return is_tail ? A_ALONE : A_MOVE;
  endfunction

  function automatic order_id_t slot_id(logic [SLOT_W-1:0] slot, logic [GEN_W-1:0] gen);
    return '{transient: 1'b0, lane: LANE_ID, slot: slot, gen: gen};
  endfunction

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
    crossed_n              = crossed;
    price_level_n          = price_level;
    volume_n               = volume;
    imbalance_n            = imbalance;
    surplus_n              = surplus;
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
          crossed_n     = result_cross;
          price_level_n = result_level;
          volume_n      = result_volume;
          imbalance_n   = result_imbalance;
          surplus_n     = result_surplus;
          result_load   = 1'b1;
          state_n       = S_PRICE;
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
      crossed     <= crossed_n;
      price_level <= price_level_n;
      volume      <= volume_n;
      imbalance   <= imbalance_n;
      surplus     <= surplus_n;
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

  // Level, head record and slot of each side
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
      if (rec_load[s]) begin
        side_rec[s] <= side_rec_n[s];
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

endmodule
