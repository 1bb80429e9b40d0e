// ============================================================================
// hsm_implied_tops.sv : source fetch and implied top publication
// ============================================================================

module hsm_implied_tops
  import hsm_pkg::*;
  import hsm_lane_pkg::*;
#(
    parameter int SLOTS = RELATION_SLOTS,
    parameter int SLOT_INDEX_W = RELATION_SLOT_W,
    parameter int LINKS = 2
) (
    input  logic                            clk,
    input  logic                            rst_n,
    input  logic                            go,
    input  logic                            tops_start,
    input  logic                            tops_owns,
    output logic                            tops_done,
    output logic                            tops_emit,
    output event_t                          tops_evt,
    output logic                            fetch_read,
    output logic        [LOCAL_INSTR_W-1:0] fetch_instr,
    output logic                            fetch_side,
    output logic        [      LEVEL_W-1:0] fetch_level,
    input  best_t                           book_best_buy,
    input  best_t                           book_best_sell,
    output logic                            fetch_update,
    output logic        [LOCAL_INSTR_W-1:0] fetch_update_instr,
    output logic                            fetch_update_side,
    output best_t                           fetch_update_value,
    input  logic        [        SLOTS-1:0] touched,
    input  logic        [        SLOTS-1:0] slot_init,
    input  logic        [LOCAL_INSTR_W-1:0] slot_local        [SLOTS],
    input  logic        [      INSTR_W-1:0] slot_instrument   [SLOTS],
    input  best_t                           best              [SLOTS][    2],
    input  logic                            best_known        [SLOTS][    2],
    input  logic                            total_known       [SLOTS][    2],
    input  logic        [      TOTAL_W-1:0] total             [SLOTS][    2],
    input  logic                            link_valid        [SLOTS][LINKS],
    input  logic                            link_active       [SLOTS][LINKS],
    input  logic                            link_front        [SLOTS][LINKS],
    input  logic signed [ REL_OFFSET_W-1:0] link_offset       [SLOTS][LINKS],
    input  best_t                           copy_a            [SLOTS][LINKS][2],
    input  best_t                           copy_b            [SLOTS][LINKS][2],
    input  logic        [ SLOT_INDEX_W-1:0] link_a_slot       [SLOTS][LINKS],
    input  logic        [ SLOT_INDEX_W-1:0] link_b_slot       [SLOTS][LINKS],
    input  logic                            slot_used         [SLOTS],
    input  logic        [ SLOT_INDEX_W-1:0] rank              [SLOTS],
    output logic                            marks_clear,
    output logic                            busy
);

  localparam int SIDES = 2 * SLOTS;
  localparam int SIDE_INDEX_W = SLOT_INDEX_W + 1;
  localparam int QUEUE_DEPTH = 16;
  localparam int QUEUE_W = $clog2(QUEUE_DEPTH);
  localparam int COUNT_W = QUEUE_W + 1;
  localparam int SUM_W = LEVEL_W + 6;

  typedef enum logic [2:0] {
    T_IDLE,
    T_FETCH_PICK,
    T_FETCH_LOOK,
    T_FETCH_WRITE,
    T_FETCH_READ,
    T_FETCH_DATA,
    T_PICK,
    T_FINISH
  } tops_state_e;

  tops_state_e state;
  tops_state_e state_next;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      state <= T_IDLE;
    end else if (state != state_next) begin
      state <= state_next;
    end
  end

  assign busy = state != T_IDLE;

  // ==========================================================================
  // Source fetch
  // ==========================================================================

  logic  [       SIDES-1:0] need;
  logic                     need_found;
  logic  [SIDE_INDEX_W-1:0] need_index;
  best_t                    looked;

  for (genvar s = 0; s < SLOTS; s++) begin : g_need
    for (genvar d = 0; d < 2; d++) begin : g_side
      assign need[2*s+d] = touched[s] &&
          (!best_known[s][d] || (best[s][d].valid && !total_known[s][d]));
    end
  end

  hsm_lane_find #(
      .WIDTH  (SIDES),
      .HIGHEST(1'b0)
  ) u_need_find (
      .bits (need),
      .found(need_found),
      .index(need_index)
  );

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      fetch_instr <= '0;
      fetch_side  <= 1'b0;
    end else if ((state == T_FETCH_PICK) && need_found) begin
      fetch_instr <= slot_local[need_index[SIDE_INDEX_W-1:1]];
      fetch_side  <= need_index[0];
    end
  end

  // The lookup result and the read level are held one cycle, so neither the
  // best lookup nor the slot select reaches the snoop or the bank address.
  // A side whose best is known reads its level at once.
  always_ff @(posedge clk) begin
    if (state == T_FETCH_LOOK) begin
      looked <= fetch_side ? book_best_sell : book_best_buy;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      fetch_level <= '0;
    end else if ((state == T_FETCH_PICK) && need_found &&
                 best_known[need_index[SIDE_INDEX_W-1:1]][need_index[0]]) begin
      fetch_level <= best[need_index[SIDE_INDEX_W-1:1]][need_index[0]].level;
    end else if ((state == T_FETCH_WRITE) && looked.valid) begin
      fetch_level <= looked.level;
    end
  end

  assign fetch_update       = state == T_FETCH_WRITE;
  assign fetch_update_instr = fetch_instr;
  assign fetch_update_side  = fetch_side;
  assign fetch_update_value = looked;
  assign fetch_read         = state == T_FETCH_READ;

  // ==========================================================================
  // Order of the touched instruments
  // ==========================================================================

  // The touched slots are laid out by rank when the fetch ends, and every
  // other cycle a pick takes the lowest rank left. The rank is the position
  // of the slot's instrument number among the used slots.
  logic [       SLOTS-1:0] rank_hot       [SLOTS];
  logic [       SLOTS-1:0] by_rank;
  logic [       SLOTS-1:0] remaining;
  logic [       SLOTS-1:0] remaining_next;
  logic                    remaining_any;
  logic [SLOT_INDEX_W-1:0] lowest_rank;
  logic                    rank_load;
  logic                    pick_take;
  logic                    pick_wait;
  logic                    picked_valid;
  logic [SLOT_INDEX_W-1:0] picked_rank;
  logic [       SLOTS-1:0] picked_hit;
  logic [SLOT_INDEX_W-1:0] picked_slot;
  logic                    queue_room;

  for (genvar s = 0; s < SLOTS; s++) begin : g_rank
    assign rank_hot[s]   = slot_used[s] ? (SLOTS'(1) << rank[s]) : '0;
    assign picked_hit[s] = slot_used[s] && (rank[s] == picked_rank);
  end

  always_comb begin
    by_rank = '0;
    for (int s = 0; s < SLOTS; s++) begin
      if (touched[s]) begin
        by_rank = by_rank | rank_hot[s];
      end
    end
  end

  hsm_lane_find #(
      .WIDTH  (SLOTS),
      .HIGHEST(1'b0)
  ) u_lowest_find (
      .bits (remaining),
      .found(remaining_any),
      .index(lowest_rank)
  );

  assign rank_load = (state == T_FETCH_PICK) && !need_found;
  assign pick_take = (state == T_PICK) && remaining_any && !pick_wait && queue_room;

  always_comb begin
    remaining_next = remaining;
    if (rank_load) begin
      remaining_next = by_rank;
    end else if (pick_take) begin
      remaining_next[lowest_rank] = 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      remaining <= '0;
    end else if (remaining != remaining_next) begin
      remaining <= remaining_next;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      pick_wait    <= 1'b0;
      picked_valid <= 1'b0;
    end else if (pick_take || pick_wait || picked_valid) begin
      pick_wait    <= pick_take;
      picked_valid <= pick_take;
    end
  end

  always_ff @(posedge clk) begin
    if (pick_take) begin
      picked_rank <= lowest_rank;
    end
  end

  // Every used slot has a rank of its own, so the found flag is not needed
  /* verilator lint_off PINCONNECTEMPTY */
  hsm_lane_find #(
      .WIDTH  (SLOTS),
      .HIGHEST(1'b0)
  ) u_picked_find (
      .bits (picked_hit),
      .found(),
      .index(picked_slot)
  );
  /* verilator lint_on PINCONNECTEMPTY */

  // ==========================================================================
  // Top computation
  // ==========================================================================

  typedef struct packed {
    logic               exists;
    logic [LEVEL_W-1:0] level;
    logic [TOTAL_W-1:0] quantity;
  } top_value_t;

  logic                           item_valid;
  logic        [SLOT_INDEX_W-1:0] item_slot;
  logic                           item_side;
  logic                           second_due;
  logic        [SLOT_INDEX_W-1:0] second_slot;

  logic                           read_valid;
  logic        [SLOT_INDEX_W-1:0] read_slot;
  logic                           read_side;
  logic                           read_usable [LINKS];
  logic                           read_front  [LINKS];
  logic signed [REL_OFFSET_W-1:0] read_offset [LINKS];
  best_t                          read_a      [LINKS];
  best_t                          read_b      [LINKS];
  logic        [     TOTAL_W-1:0] read_qty_a  [LINKS];
  logic        [     TOTAL_W-1:0] read_qty_b  [LINKS];

  logic                           min_valid;
  logic        [SLOT_INDEX_W-1:0] min_slot;
  logic                           min_side;
  logic                           min_ok      [LINKS];
  logic        [     LEVEL_W-1:0] min_level   [LINKS];
  logic        [     TOTAL_W-1:0] link_qty    [LINKS];

  logic                           top_valid;
  logic        [SLOT_INDEX_W-1:0] top_slot;
  logic                           top_side;
  top_value_t                     top_value;
  top_value_t                     top_next;

  top_value_t                     last        [SLOTS] [2];
  logic                           top_changed;

  logic        [     COUNT_W-1:0] in_flight;
  logic        [     COUNT_W-1:0] queue_count;

  assign in_flight = COUNT_W'({picked_valid, 1'b0}) + COUNT_W'(item_valid) +
      COUNT_W'(second_due) + COUNT_W'(read_valid) + COUNT_W'(min_valid) + COUNT_W'(top_valid);
  assign queue_room = (queue_count + in_flight) <= COUNT_W'(QUEUE_DEPTH - 2);

  // Each pick gives its bid in the first cycle and its ask in the next
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      item_valid <= 1'b0;
      second_due <= 1'b0;
    end else if (picked_valid || item_valid || second_due) begin
      item_valid <= picked_valid || second_due;
      second_due <= picked_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (picked_valid || second_due) begin
      item_slot <= picked_valid ? picked_slot : second_slot;
      item_side <= second_due ? SIDE_SELL : SIDE_BUY;
    end
  end

  always_ff @(posedge clk) begin
    if (picked_valid) begin
      second_slot <= picked_slot;
    end
  end

  // Source totals
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      read_valid <= 1'b0;
    end else if (read_valid != item_valid) begin
      read_valid <= item_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (item_valid) begin
      read_slot <= item_slot;
      read_side <= item_side;
      for (int j = 0; j < LINKS; j++) begin
        read_usable[j] <= link_valid[item_slot][j] && link_active[item_slot][j];
        read_front[j] <= link_front[item_slot][j];
        read_offset[j] <= link_offset[item_slot][j];
        read_a[j] <= copy_a[item_slot][j][item_side];
        read_b[j] <= copy_b[item_slot][j][link_front[item_slot][j]?item_side : !item_side];
        read_qty_a[j] <= total[link_a_slot[item_slot][j]][item_side];
        read_qty_b[j]  <= total[link_b_slot[item_slot][j]][link_front[item_slot][j] ?
                                                           item_side : !item_side];
      end
    end
  end

  // Price and quantity of each relation, formed as for the candidates
  logic                    price_ok [LINKS];
  logic signed [SUM_W-1:0] price_sum[LINKS];

  always_comb begin
    for (int j = 0; j < LINKS; j++) begin
      if (read_front[j]) begin
        price_sum[j] = $signed({6'd0, read_a[j].level}) + $signed({6'd0, read_b[j].level}) -
            SUM_W'(read_offset[j]);
      end else begin
        price_sum[j] = $signed({6'd0, read_a[j].level}) - $signed({6'd0, read_b[j].level}) +
            SUM_W'(read_offset[j]);
      end
      price_ok[j] = read_usable[j] && read_a[j].valid && read_b[j].valid &&
          (price_sum[j][SUM_W-1:LEVEL_W] == '0);
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      min_valid <= 1'b0;
    end else if (min_valid != read_valid) begin
      min_valid <= read_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (read_valid) begin
      min_slot <= read_slot;
      min_side <= read_side;
      for (int j = 0; j < LINKS; j++) begin
        min_ok[j]    <= price_ok[j];
        min_level[j] <= price_sum[j][LEVEL_W-1:0];
        link_qty[j]  <= (read_qty_a[j] < read_qty_b[j]) ? read_qty_a[j] : read_qty_b[j];
      end
    end
  end

  // Better price of two relations, quantities summed at equal price
  logic second_better;

  assign second_better = (min_side == SIDE_BUY) ? (min_level[1] > min_level[0]) :
      (min_level[1] < min_level[0]);

  always_comb begin
    top_next = '0;
    if (min_ok[0] && min_ok[1] && (min_level[0] == min_level[1])) begin
      top_next = '{exists: 1'b1, level: min_level[0], quantity: link_qty[0] + link_qty[1]};
    end else if (min_ok[1] && (!min_ok[0] || second_better)) begin
      top_next = '{exists: 1'b1, level: min_level[1], quantity: link_qty[1]};
    end else if (min_ok[0]) begin
      top_next = '{exists: 1'b1, level: min_level[0], quantity: link_qty[0]};
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      top_valid <= 1'b0;
    end else if (top_valid != min_valid) begin
      top_valid <= min_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (min_valid) begin
      top_slot  <= min_slot;
      top_side  <= min_side;
      top_value <= top_next;
    end
  end

  // Last published tops
  assign top_changed = top_valid && (top_value != last[top_slot][top_side]);

  for (genvar s = 0; s < SLOTS; s++) begin : g_last
    for (genvar d = 0; d < 2; d++) begin : g_side
      always_ff @(posedge clk) begin
        if (!rst_n) begin
          last[s][d] <= '0;
        end else if (slot_init[s] ||
                     (top_changed && (top_slot == SLOT_INDEX_W'(s)) && (top_side == 1'(d)))) begin
          last[s][d] <= slot_init[s] ? '0 : top_value;
        end
      end
    end
  end

  // ==========================================================================
  // Event queue
  // ==========================================================================

  implied_top_t                queue      [QUEUE_DEPTH];
  logic          [QUEUE_W-1:0] queue_head;
  logic          [QUEUE_W-1:0] queue_tail;
  logic                        finishing;
  logic          [        1:0] pop_count;
  implied_pair_t               pair;

  assign finishing = (state == T_FINISH) && (in_flight == '0) && !top_changed;

  always_comb begin
    pop_count = 2'd0;
    if (tops_owns && go) begin
      if (queue_count >= COUNT_W'(2)) begin
        pop_count = 2'd2;
      end else if (finishing && (queue_count == COUNT_W'(1))) begin
        pop_count = 2'd1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (top_changed) begin
      queue[queue_tail] <= '{
          quantity: top_value.quantity,
          level: top_value.level,
          exists: top_value.exists,
          side: top_side,
          instrument: slot_instrument[top_slot]
      };
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      queue_head  <= '0;
      queue_tail  <= '0;
      queue_count <= '0;
    end else if (top_changed || (pop_count != 2'd0)) begin
      queue_head  <= queue_head + QUEUE_W'(pop_count);
      queue_tail  <= queue_tail + QUEUE_W'(top_changed);
      queue_count <= queue_count + COUNT_W'(top_changed) - COUNT_W'(pop_count);
    end
  end

  assign pair.first  = queue[queue_head];
  assign pair.two    = pop_count == 2'd2;
  assign pair.second = (pop_count == 2'd2) ? queue[queue_head+QUEUE_W'(1)] : '0;

  assign tops_emit   = pop_count != 2'd0;
  assign tops_evt    = implied_top_event(pair, 1'b0);

  // ==========================================================================
  // Step control
  // ==========================================================================

  always_comb begin
    state_next  = state;
    tops_done   = 1'b0;
    marks_clear = 1'b0;
    case (state)
      T_IDLE: begin
        if (tops_start && tops_owns) begin
          state_next = T_FETCH_PICK;
        end
      end
      T_FETCH_PICK: begin
        if (!need_found) begin
          state_next = T_PICK;
        end else if (!best_known[need_index[SIDE_INDEX_W-1:1]][need_index[0]]) begin
          state_next = T_FETCH_LOOK;
        end else begin
          state_next = T_FETCH_READ;
        end
      end
      T_FETCH_LOOK:  state_next = T_FETCH_WRITE;
      T_FETCH_WRITE: state_next = looked.valid ? T_FETCH_READ : T_FETCH_PICK;
      T_FETCH_READ:  state_next = T_FETCH_DATA;
      T_FETCH_DATA:  state_next = T_FETCH_PICK;
      T_PICK: begin
        if (!remaining_any) begin
          state_next = T_FINISH;
        end
      end
      default: begin
        if (finishing && (queue_count == '0)) begin
          tops_done   = 1'b1;
          marks_clear = 1'b1;
          state_next  = T_IDLE;
        end
      end
    endcase
  end

endmodule
