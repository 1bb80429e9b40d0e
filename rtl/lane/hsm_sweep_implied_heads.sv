// ============================================================================
// hsm_sweep_implied_heads.sv : source levels and head records of implied fills
// ============================================================================

module hsm_sweep_implied_heads
  import hsm_pkg::*;
  import hsm_lane_pkg::*;
#(
    parameter int LANE = 0
) (
    input  logic                          clk,
    input  logic            [        1:0] level_due,
    input  logic            [        1:0] record_due,
    input  level_t                        read_entry,
    input  record_t                       read_record,
    input  logic            [  QTY_W-1:0] remaining,
    input  logic            [ FIRM_W-1:0] firm,
    input  logic            [        1:0] refresh_due,
    input  logic                          prep,
    input  logic                          fill_step,
    input  logic                          cancel_step [2],
    input  logic                          current,
    input  implied_source_t               source      [2],
    input  logic            [PRICE_W-1:0] source_price[2],
    output level_t                        level       [2],
    output logic            [ SLOT_W-1:0] head        [2],
    output record_t                       rec         [2],
    output logic                          whole       [2],
    output logic                          tail        [2],
    output logic                          same_firm   [2],
    output logic                          used        [2],
    output logic            [  QTY_W-1:0] qty,
    output logic            [TOTAL_W-1:0] visible_next[2],
    output logic            [ SLOT_W-1:0] old_slot    [2],
    output logic            [  GEN_W-1:0] old_gen     [2],
    output logic            [ SLOT_W-1:0] old_tail    [2],
    output logic            [  QTY_W-1:0] new_open    [2],
    output logic            [  QTY_W-1:0] new_visible [2],
    output event_t                        fill_event,
    output event_t                        cancel_event
);

  localparam logic [LANE_W-1:0] LANE_ID = LANE_W'(LANE);
  localparam int A = 0;
  localparam int B = 1;

  // ==========================================================================
  // Registers
  // ==========================================================================

  // Head compares
  logic [QTY_W-1:0] hidden[2];
  logic fits[2], fits_n[2];
  logic a_at_most_b, a_at_most_b_n;
  logic b_at_most_a, b_at_most_a_n;

  // Fill results kept for the writes and events
  logic [QTY_W-1:0] refresh_add[2];
  logic [QTY_W-1:0] fill_qty;
  logic [SESSION_W-1:0] fill_session[2];
  logic [QTY_W-1:0] fill_leaves[2];

  level_t level_n[2];
  logic [SLOT_W-1:0] head_n[2];
  record_t rec_n[2];
  logic [QTY_W-1:0] refresh[2];

  // ==========================================================================
  // Fill quantity
  // ==========================================================================

  // The smallest of the two shown parts and the remaining quantity, from
  // compares taken when the records were captured
  assign used[A] = fits[A] && a_at_most_b;
  assign used[B] = fits[B] && b_at_most_a;
  assign qty = used[A] ? rec[A].visible : used[B] ? rec[B].visible : remaining;

  for (genvar s = 0; s < 2; s++) begin : g_shown
    assign refresh[s]      = min_qty(rec[s].display, hidden[s]);
    assign visible_next[s] = level_n[s].visible;
  end

  // ==========================================================================
  // Head events
  // ==========================================================================

  function automatic order_id_t resting_id(logic [SLOT_W-1:0] slot, logic [GEN_W-1:0] gen);
    return '{transient: 1'b0, lane: LANE_ID, slot: slot, gen: gen};
  endfunction

  // Fill report of a source head, from what the fill step kept of it
  always_comb begin
    fill_event            = '0;
    fill_event.kind       = EVT_IMPLIED;
    fill_event.side       = source[current].side;
    fill_event.instrument = source[current].instrument;
    fill_event.session    = fill_session[current];
    fill_event.order_id   = resting_id(old_slot[current], old_gen[current]);
    fill_event.quantity   = TOTAL_W'(fill_qty);
    fill_event.leaves     = fill_leaves[current];
    fill_event.price      = source_price[current];
  end

  assign cancel_event = order_event(
      EVT_CANCELLED,
      CXL_STP_RESTING,
      source[current].side,
      source[current].instrument,
      rec[current].session,
      resting_id(
          head[current], rec[current].gen
      ),
      rec[current].open,
      '0
  );

  // ==========================================================================
  // Next levels, heads and records
  // ==========================================================================

  always_comb begin
    level_n       = level;
    head_n        = head;
    rec_n         = rec;
    fits_n        = fits;
    a_at_most_b_n = a_at_most_b;
    b_at_most_a_n = b_at_most_a;

    // Captures of the reads of the last cycle
    for (int s = 0; s < 2; s++) begin
      if (level_due[s]) begin
        level_n[s] = read_entry;
        head_n[s]  = read_entry.head;
      end
      if (record_due[s]) begin
        rec_n[s]  = read_record;
        fits_n[s] = read_record.visible <= remaining;
      end
    end
    if (record_due[A]) begin
      a_at_most_b_n = read_record.visible <= rec[B].visible;
      b_at_most_a_n = rec[B].visible <= read_record.visible;
    end else if (record_due[B]) begin
      a_at_most_b_n = rec[A].visible <= read_record.visible;
      b_at_most_a_n = read_record.visible <= rec[A].visible;
    end

    // The new shown part of an iceberg joins its level a cycle after the fill
    for (int s = 0; s < 2; s++) begin
      if (refresh_due[s]) begin
        level_n[s].visible = total_plus(level[s].visible, refresh_add[s]);
        level_n[s].hidden  = total_minus(level[s].hidden, refresh_add[s]);
      end
    end

    // Compares of a kept head taken again
    if (prep) begin
      fits_n[A]     = rec[A].visible <= remaining;
      fits_n[B]     = rec[B].visible <= remaining;
      a_at_most_b_n = rec[A].visible <= rec[B].visible;
      b_at_most_a_n = rec[B].visible <= rec[A].visible;
    end

    // Fill on both heads
    if (fill_step) begin
      for (int s = 0; s < 2; s++) begin
        level_n[s].visible = total_minus(level[s].visible, qty);
        if (!used[s]) begin
          rec_n[s].open    = rec[s].open - qty;
          rec_n[s].visible = rec[s].visible - qty;
        end else if (!tail[s]) begin
          head_n[s]       = rec[s].next;
          level_n[s].head = rec[s].next;
          if (!whole[s]) begin
            level_n[s].tail = head[s];
          end
        end
      end
    end

    // Cancel of a same-firm head
    for (int s = 0; s < 2; s++) begin
      if (cancel_step[s]) begin
        level_n[s].visible = total_minus(level[s].visible, rec[s].visible);
        level_n[s].hidden  = total_minus(level[s].hidden, hidden[s]);
        if (!tail[s]) begin
          head_n[s]       = rec[s].next;
          level_n[s].head = rec[s].next;
        end
      end
    end
  end

  // ==========================================================================
  // Registers
  // ==========================================================================

  for (genvar s = 0; s < 2; s++) begin : g_source
    always_ff @(posedge clk) begin
      if (level_due[s] || fill_step || cancel_step[s] || refresh_due[s]) begin
        level[s] <= level_n[s];
      end
    end

    always_ff @(posedge clk) begin
      if (level_due[s] || fill_step || cancel_step[s]) begin
        head[s] <= head_n[s];
      end
    end

    always_ff @(posedge clk) begin
      if (record_due[s] || fill_step) begin
        rec[s] <= rec_n[s];
      end
    end

    // The fill decisions are taken from the RAM word into flops
    always_ff @(posedge clk) begin
      if (record_due[s]) begin
        hidden[s]    <= read_record.open - read_record.visible;
        whole[s]     <= read_record.visible == read_record.open;
        tail[s]      <= read_record.next == head[s];
        same_firm[s] <= read_record.firm == firm;
      end
    end

    always_ff @(posedge clk) begin
      if (record_due[s] || prep) begin
        fits[s] <= fits_n[s];
      end
    end

    // What the left-over writes and the events of the fill need of the
    // head, which the next head read overwrites
    always_ff @(posedge clk) begin
      if (fill_step || cancel_step[s]) begin
        old_slot[s] <= head[s];
        old_gen[s]  <= rec[s].gen;
        old_tail[s] <= level[s].tail;
      end
    end

    always_ff @(posedge clk) begin
      if (fill_step) begin
        new_open[s]     <= used[s] ? hidden[s] : rec[s].open - qty;
        new_visible[s]  <= used[s] ? refresh[s] : rec[s].visible - qty;
        refresh_add[s]  <= refresh[s];
        fill_session[s] <= rec[s].session;
        fill_leaves[s]  <= rec[s].open - qty;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (record_due[A] || record_due[B] || prep) begin
      a_at_most_b <= a_at_most_b_n;
      b_at_most_a <= b_at_most_a_n;
    end
  end

  always_ff @(posedge clk) begin
    if (fill_step) begin
      fill_qty <= qty;
    end
  end

endmodule
