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
    input  logic                       clk,
    input  logic                       rst_n,
    input  logic                       go,
    input  logic                       tops_start,
    input  logic                       tops_owns,
    input  logic                       quick_arm,
    input  logic   [LOCAL_INSTR_W-1:0] quick_instr,
    output logic                       tops_done,
    output logic                       tops_fetch,
    output logic                       tops_hold,
    output logic                       tops_hold_next,
    output logic                       tops_emit,
    output event_t                     tops_evt,
    output logic                       fetch_read,
    output logic   [LOCAL_INSTR_W-1:0] fetch_instr,
    output logic                       fetch_side,
    output logic   [      LEVEL_W-1:0] fetch_level,
    input  best_t                      book_best_buy,
    input  best_t                      book_best_sell,
    output logic                       fetch_update,
    output logic   [LOCAL_INSTR_W-1:0] fetch_update_instr,
    output logic                       fetch_update_side,
    output best_t                      fetch_update_value,
    input  logic   [        SLOTS-1:0] touched,
    input  logic   [        SLOTS-1:0] own_touched,
    input  logic   [        SLOTS-1:0] slot_init,
    input  logic   [LOCAL_INSTR_W-1:0] slot_local        [SLOTS],
    input  logic   [      INSTR_W-1:0] slot_instrument   [SLOTS],
    input  best_t                      best              [SLOTS][    2],
    input  logic                       best_known        [SLOTS][    2],
    input  logic                       total_known       [SLOTS][    2],
    input  logic   [      TOTAL_W-1:0] total             [SLOTS][    2],
    input  logic                       link_valid        [SLOTS][LINKS],
    input  logic                       link_front        [SLOTS][LINKS],
    input  logic   [ SLOT_INDEX_W-1:0] link_a_slot       [SLOTS][LINKS],
    input  logic   [ SLOT_INDEX_W-1:0] link_b_slot       [SLOTS][LINKS],
    input  logic                       link_ok           [SLOTS][LINKS][2],
    input  logic   [      LEVEL_W-1:0] link_level        [SLOTS][LINKS][2],
    input  logic                       slot_used         [SLOTS],
    input  logic   [ SLOT_INDEX_W-1:0] rank              [SLOTS],
    output logic                       marks_clear,
    output logic                       stepping,
    output logic                       busy
);

  localparam int SIDES = 2 * SLOTS;
  localparam int SIDE_INDEX_W = SLOT_INDEX_W + 1;
  localparam int QUEUE_DEPTH = 16;
  localparam int LANES = 2;
  localparam int TOPS_READ = 2 * LANES;
  localparam int QUEUE_W = $clog2(QUEUE_DEPTH);
  localparam int COUNT_W = QUEUE_W + 1;

  // The checker bind names the lookup state by its value, 2
  typedef enum logic [2:0] {
    T_IDLE,
    T_FETCH,
    T_FETCH_LOOK,
    T_SETTLE,
    T_PICK
  } tops_state_e;

  tops_state_e state;
  tops_state_e state_next;
  logic        starting;
  logic        idle_load;
  logic        read_over;
  logic        owned;
  logic        quick_pend;
  logic        quick_start;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      state <= T_IDLE;
    end else if (state != state_next) begin
      state <= state_next;
    end
  end

  // The first fetch and the first slot are picked in every idle cycle and in
  // every cycle after the last slot read of a step, so the step does work
  // from its tops_start cycle, which may follow the done cycle of the step
  // before. Once read_over is set, the slot registers hold that pick and the
  // running step reads no more. This relies on the command engine starting
  // the step only once the unit has seen every book change, when marks and
  // known flags no longer move.
  assign starting  = (state == T_IDLE) && (tops_start || quick_start);
  assign idle_load = ((state == T_IDLE) && !starting) || read_over;
  assign busy      = (state != T_IDLE) || starting || quick_pend;

  // Only an owned step fetches, so only its cycles steer the best bus. The
  // ownership is kept in a flop from the start, because tops_owns arrives
  // late from the command engine.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      owned <= 1'b0;
    end else if (starting && (owned != (tops_owns && !quick_start))) begin
      owned <= tops_owns && !quick_start;
    end
  end

  assign stepping = (state != T_IDLE) && owned;

  // ==========================================================================
  // Source fetch
  // ==========================================================================

  // One side is issued a cycle: its best is written to the unit when it was
  // unknown, and its level is read when the best is valid. A lookup gives
  // both sides of an instrument, so the second side of the same slot needs
  // no lookup of its own.
  logic  [        SIDES-1:0] need;
  logic  [        SIDES-1:0] fetch_left;
  logic  [        SIDES-1:0] fetch_taken;
  logic  [        SIDES-1:0] fetch_pool;
  logic                      fetch_valid;
  logic  [ SLOT_INDEX_W-1:0] fetch_slot;
  logic                      fetch_known;
  logic                      fetch_look;
  logic                      fetch_issue;
  logic                      fetch_load;
  logic                      look_capture;
  logic                      look_done;
  logic  [ SLOT_INDEX_W-1:0] look_slot;
  best_t                     looked       [2];
  best_t                     issue_value;

  logic                      next_found;
  logic  [ SIDE_INDEX_W-1:0] next_index;
  logic                      next_side;
  logic                      next_known;
  logic                      next_look;
  logic  [LOCAL_INSTR_W-1:0] next_instr;
  logic  [      LEVEL_W-1:0] next_level;

  for (genvar s = 0; s < SLOTS; s++) begin : g_need
    for (genvar d = 0; d < 2; d++) begin : g_side
      assign need[2*s+d] = slot_used[s] && (touched[s] || own_touched[s]) &&
          (!best_known[s][d] || (best[s][d].valid && !total_known[s][d]));
    end
  end

  assign tops_fetch = |need;

  // The idle pool and the pool of the running step are searched side by
  // side, and tops_start only picks one result, because it arrives late
  localparam int POOL_IDLE = 0;
  localparam int POOL_STEP = 1;

  logic [        SIDES-1:0] pool      [2];
  logic                     pool_found[2];
  logic [ SIDE_INDEX_W-1:0] pool_index[2];
  logic                     pool_known[2];
  logic                     pool_look [2];
  logic [LOCAL_INSTR_W-1:0] pool_instr[2];
  logic [      LEVEL_W-1:0] pool_level[2];

  assign pool[POOL_IDLE] = quick_pend ? '0 : need;
  assign pool[POOL_STEP] = fetch_left;
  assign fetch_pool      = idle_load ? pool[POOL_IDLE] : pool[POOL_STEP];

  // Lowest side of each pool. The tree carries the known flag, best level
  // and instrument of each side with its index, so no select by the found
  // index follows the search.
  typedef struct packed {
    logic                     known;
    logic [LEVEL_W-1:0]       level;
    logic [LOCAL_INSTR_W-1:0] instr;
  } fetch_leaf_t;

  fetch_leaf_t leaf[SIDES];

  for (genvar i = 0; i < SIDES; i++) begin : g_leaf
    assign leaf[i] = '{
            known: best_known[i/2][i%2],
            level: best[i/2][i%2].level,
            instr: slot_local[i/2]
        };
  end

  for (genvar p = 0; p < 2; p++) begin : g_pool
    logic                           node_valid  [2*SIDES];
    logic        [SIDE_INDEX_W-1:0] node_index  [2*SIDES];
    fetch_leaf_t                    node_leaf   [2*SIDES];
    logic        [SLOT_INDEX_W-1:0] slot;
    logic                           side;
    logic                           looked_here;

    for (genvar i = 0; i < SIDES; i++) begin : g_leaves
      assign node_valid[SIDES+i] = pool[p][i];
      assign node_index[SIDES+i] = SIDE_INDEX_W'(i);
      assign node_leaf[SIDES+i]  = leaf[i];
    end

    for (genvar n = 1; n < SIDES; n++) begin : g_nodes
      assign node_valid[n] = node_valid[2*n] || node_valid[2*n+1];
      assign node_index[n] = node_valid[2*n] ? node_index[2*n] : node_index[2*n+1];
      assign node_leaf[n]  = node_valid[2*n] ? node_leaf[2*n] : node_leaf[2*n+1];
    end

    assign node_valid[0] = 1'b0;
    assign node_index[0] = '0;
    assign node_leaf[0]  = '0;

    assign pool_found[p] = node_valid[1];
    assign pool_index[p] = node_index[1];
    assign slot          = pool_index[p][SIDE_INDEX_W-1:1];
    assign side          = pool_index[p][0];
    assign pool_known[p] = node_leaf[1].known;
    assign looked_here   = (p == POOL_STEP) && look_done && (look_slot == slot);
    assign pool_look[p]  = !pool_known[p] && !looked_here;
    assign pool_instr[p] = node_leaf[1].instr;
    assign pool_level[p] = pool_known[p] ? node_leaf[1].level : looked[side].level;
  end

  assign next_found = idle_load ? pool_found[POOL_IDLE] : pool_found[POOL_STEP];
  assign next_index = idle_load ? pool_index[POOL_IDLE] : pool_index[POOL_STEP];
  assign next_known = idle_load ? pool_known[POOL_IDLE] : pool_known[POOL_STEP];
  assign next_look = idle_load ? pool_look[POOL_IDLE] : pool_look[POOL_STEP];
  assign next_instr = idle_load ? pool_instr[POOL_IDLE] : pool_instr[POOL_STEP];
  assign next_level = idle_load ? pool_level[POOL_IDLE] : pool_level[POOL_STEP];
  assign next_side = next_index[0];

  // Taken side out of the pool
  assign fetch_taken = SIDES'(next_found) << next_index;

  assign fetch_issue = fetch_valid && !fetch_look && (starting || (state == T_FETCH));
  assign fetch_load = (idle_load && (next_found || fetch_valid)) || fetch_issue;
  assign look_capture = state == T_FETCH_LOOK;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      fetch_valid <= 1'b0;
      fetch_look  <= 1'b0;
      fetch_left  <= '0;
    end else if (fetch_load) begin
      fetch_valid <= next_found;
      fetch_look  <= next_found && next_look;
      fetch_left  <= fetch_pool & ~fetch_taken;
    end else if (look_capture) begin
      fetch_look <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (fetch_load && next_found) begin
      fetch_slot  <= next_index[SIDE_INDEX_W-1:1];
      fetch_known <= next_known;
    end
  end

  // The read level comes from flops, never from the lookup of its own cycle
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      fetch_instr <= '0;
      fetch_side  <= 1'b0;
      fetch_level <= '0;
    end else if (fetch_load && next_found) begin
      fetch_instr <= next_instr;
      fetch_side  <= next_side;
      fetch_level <= next_level;
    end else if (look_capture) begin
      fetch_level <= fetch_side ? book_best_sell.level : book_best_buy.level;
    end
  end

  always_ff @(posedge clk) begin
    if (look_capture) begin
      looked[0] <= book_best_buy;
      looked[1] <= book_best_sell;
      look_slot <= fetch_slot;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      look_done <= 1'b0;
    end else if (look_capture || (idle_load && look_done)) begin
      look_done <= look_capture;
    end
  end

  assign issue_value        = looked[fetch_side];
  // The idle load sets fetch_look when the best of the first fetch is
  // unknown, so a fetch issued in the start cycle never writes a best. The
  // write is decoded without tops_start to keep that input off the bus.
  assign fetch_update       = fetch_valid && !fetch_look && !fetch_known && (state == T_FETCH);
  assign fetch_update_instr = fetch_instr;
  assign fetch_update_side  = fetch_side;
  assign fetch_update_value = issue_value;
  assign fetch_read         = fetch_issue && (fetch_known || issue_value.valid);

  // ==========================================================================
  // Quick step
  // ==========================================================================

  // A message that changed only the book of quick_instr reads the slots of
  // that instrument's relations, which are the only tops it can change. The
  // slot list is formed from the relation copy while the command runs and
  // kept at quick_arm, the cycle of the message's last book write. The step
  // then starts without waiting for the marks, two cycles after the write,
  // when the copies hold it.
  localparam int TARGETS = 2 * LINKS;

  logic                    target_valid   [TARGETS];
  logic [SLOT_INDEX_W-1:0] target_slot    [TARGETS];
  logic                    target_valid_n [TARGETS];
  logic [SLOT_INDEX_W-1:0] target_slot_n  [TARGETS];
  logic [       SLOTS-1:0] target_hot;
  logic [       SLOTS-1:0] quick_rank;
  logic [       SLOTS-1:0] quick_rank_n;
  logic [       SLOTS-1:0] quick_pool;
  logic                    quick_waited;

  always_comb begin
    for (int k = 0; k < TARGETS; k++) begin
      target_valid_n[k] = 1'b0;
      target_slot_n[k]  = '0;
    end
    for (int s = 0; s < SLOTS; s++) begin
      if (slot_used[s] && (slot_local[s] == quick_instr)) begin
        for (int j = 0; j < LINKS; j++) begin
          target_valid_n[2*j]   = target_valid_n[2*j] | link_valid[s][j];
          target_valid_n[2*j+1] = target_valid_n[2*j+1] | link_valid[s][j];
          target_slot_n[2*j]    = target_slot_n[2*j] | link_a_slot[s][j];
          target_slot_n[2*j+1]  = target_slot_n[2*j+1] | link_b_slot[s][j];
        end
      end
    end
  end

  // The list loads in every cycle. An enable on a change of the list put a
  // second compare behind the select over the slots.
  for (genvar k = 0; k < TARGETS; k++) begin : g_target
    always_ff @(posedge clk) begin
      if (!rst_n) begin
        target_valid[k] <= 1'b0;
        target_slot[k]  <= '0;
      end else begin
        target_valid[k] <= target_valid_n[k];
        target_slot[k]  <= target_valid_n[k] ? target_slot_n[k] : '0;
      end
    end
  end

  always_comb begin
    target_hot = '0;
    for (int k = 0; k < TARGETS; k++) begin
      if (target_valid[k]) begin
        target_hot = target_hot | (SLOTS'(1) << target_slot[k]);
      end
    end
  end

  // Ranks of the listed slots, as the marks give them
  always_comb begin
    quick_rank_n = '0;
    for (int s = 0; s < SLOTS; s++) begin
      if (target_hot[s] && slot_used[s]) begin
        quick_rank_n = quick_rank_n | (SLOTS'(1) << rank[s]);
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      quick_rank <= '0;
    end else if (quick_rank != quick_rank_n) begin
      quick_rank <= quick_rank_n;
    end
  end

  always_ff @(posedge clk) begin
    if (quick_arm) begin
      quick_pool <= quick_rank;
    end
  end

  // The pick of the cycle before the start must come from the kept list, so
  // the step starts once the request has waited a cycle and the unit is idle
  assign quick_start = quick_pend && quick_waited && (state == T_IDLE);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      quick_pend <= 1'b0;
    end else if (quick_arm || quick_start) begin
      quick_pend <= quick_arm;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      quick_waited <= 1'b0;
    end else if (quick_waited != (quick_pend && !quick_start)) begin
      quick_waited <= quick_pend && !quick_start;
    end
  end

  // ==========================================================================
  // Slot pick
  // ==========================================================================

  // The marked slots are kept by rank, the position of the slot's instrument
  // number among the used slots, and the two lowest ranks left are the
  // heads. The heads are read together in the cycle after their pick, and
  // the next pick leaves them out.
  logic [       SLOTS-1:0] rank_hot    [SLOTS];
  logic [SLOT_INDEX_W-1:0] rank_slot   [SLOTS];
  logic [       SLOTS-1:0] marked_rank;
  logic [       SLOTS-1:0] remaining;
  logic                    few;
  logic [       SLOTS-1:0] rank_pool   [    2];
  logic                    pick_found  [    2] [LANES];
  logic [SLOT_INDEX_W-1:0] pick_slot   [    2] [LANES];
  logic [       SLOTS-1:0] pick_rest   [    2];
  logic                    pick_few    [    2];
  logic                    pick_load;
  logic                    head_valid  [LANES];
  logic [SLOT_INDEX_W-1:0] head_slot   [LANES];
  logic                    piping;
  logic                    advance;
  logic                    queue_room;

  for (genvar s = 0; s < SLOTS; s++) begin : g_rank
    assign rank_hot[s] = slot_used[s] ? (SLOTS'(1) << rank[s]) : '0;
  end

  always_comb begin
    marked_rank = '0;
    for (int s = 0; s < SLOTS; s++) begin
      if (touched[s]) begin
        marked_rank = marked_rank | rank_hot[s];
      end
    end
  end

  // Slot of each rank, from flops only. Every used slot has a rank of its
  // own. A rank without a slot reads as the last slot, as a search of the
  // slots for that rank would give.
  for (genvar r = 0; r < SLOTS; r++) begin : g_rank_slot
    logic                    taken;
    logic [SLOT_INDEX_W-1:0] slot;

    always_comb begin
      taken = 1'b0;
      slot  = '0;
      for (int s = 0; s < SLOTS; s++) begin
        if (rank_hot[s][r]) begin
          taken = 1'b1;
          slot  = slot | SLOT_INDEX_W'(s);
        end
      end
    end

    assign rank_slot[r] = taken ? slot : '1;
  end

  // Idle and step picks are formed side by side, as the fetches are, and
  // the idle/step select follows them, because idle_load is late
  assign rank_pool[POOL_IDLE] = quick_pend ? quick_pool : marked_rank;
  assign rank_pool[POOL_STEP] = remaining;

  for (genvar p = 0; p < 2; p++) begin : g_pick
    hsm_implied_pick #(
        .SLOTS       (SLOTS),
        .SLOT_INDEX_W(SLOT_INDEX_W)
    ) u_pick (
        .pool     (rank_pool[p]),
        .rank_slot(rank_slot),
        .found    (pick_found[p]),
        .slot     (pick_slot[p]),
        .rest     (pick_rest[p]),
        .few      (pick_few[p])
    );
  end

  assign piping    = ((state == T_PICK) && !read_over) || (starting && !fetch_valid);
  assign advance   = piping && head_valid[0] && queue_room;
  assign pick_load = (idle_load && (pick_found[POOL_IDLE][0] || head_valid[0])) || advance;

  // A step without tops_owns holds the book writes of the next command until
  // its last slots are read, which may be in the cycle of the write, because
  // a write reaches the totals and copies a cycle later. The source
  // registers captured by then are all that the later stages use.
  // tops_hold_next frees a write of the next cycle one cycle earlier, when
  // the next read is the last and the tops queue has room for both, so
  // neither read can wait.
  logic last_read;
  logic last_two;

  assign last_read = advance && (remaining == '0);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      remaining  <= '0;
      few        <= 1'b1;
      head_valid <= '{default: 1'b0};
    end else if (pick_load) begin
      remaining  <= idle_load ? pick_rest[POOL_IDLE] : pick_rest[POOL_STEP];
      few        <= idle_load ? pick_few[POOL_IDLE] : pick_few[POOL_STEP];
      for (int k = 0; k < LANES; k++) begin
        head_valid[k] <= idle_load ? pick_found[POOL_IDLE][k] : pick_found[POOL_STEP][k];
      end
    end
  end

  for (genvar k = 0; k < LANES; k++) begin : g_head_slot
    logic found;

    assign found = idle_load ? pick_found[POOL_IDLE][k] : pick_found[POOL_STEP][k];

    always_ff @(posedge clk) begin
      if (pick_load && found) begin
        head_slot[k] <= idle_load ? pick_slot[POOL_IDLE][k] : pick_slot[POOL_STEP][k];
      end
    end
  end

  // ==========================================================================
  // Top computation
  // ==========================================================================

  typedef struct packed {
    logic               exists;
    logic [LEVEL_W-1:0] level;
    logic [TOTAL_W-1:0] quantity;
  } top_value_t;

  // Sum of two totals with the carries of a prefix tree. Synthesis builds a
  // written '+' here as a ripple chain, which misses the clock before repair.
  function automatic logic [TOTAL_W-1:0] total_sum(logic [TOTAL_W-1:0] first,
                                                   logic [TOTAL_W-1:0] second);
    logic [TOTAL_W-1:0] half_sum;
    logic [TOTAL_W-1:0] carry_out;
    logic [TOTAL_W-1:0] pass;

    half_sum  = first ^ second;
    carry_out = first & second;
    pass      = half_sum;
    for (int span = 1; span < TOTAL_W; span = 2 * span) begin
      carry_out = carry_out | (pass & (carry_out << span));
      pass      = pass & (pass << span);
    end
    return half_sum ^ (carry_out << 1);
  endfunction

  // Whether two totals sum to a third, without a carry chain. The XOR of
  // the three gives the carry into each bit, were the sum right, and each
  // such carry must follow from the bit below.
  function automatic logic total_sum_equal(logic [TOTAL_W-1:0] first, logic [TOTAL_W-1:0] second,
                                           logic [TOTAL_W-1:0] sum);
    logic [TOTAL_W-1:0] carry_in;
    logic [TOTAL_W-1:0] carry_out;

    carry_in  = first ^ second ^ sum;
    carry_out = (first & second) | ((first ^ second) & ~sum);
    return (carry_in == (carry_out << 1));
  endfunction

  logic                                 source_valid   [LANES];
  logic                                 top_valid      [LANES];
  logic                                 top_changed    [LANES] [2];
  top_value_t                           top_value      [LANES] [2];
  logic                [   INSTR_W-1:0] top_instrument [LANES];
  logic                [SLOT_INDEX_W-1:0] top_slot     [LANES];
  top_value_t                           last           [SLOTS] [2];
  logic                                 source_any;

  // Each read lane takes one head: the source totals, both sides and both
  // relations, then the tops and whether they differ from the last published
  // ones
  for (genvar k = 0; k < LANES; k++) begin : g_read_lane
    logic                    source_slot_valid;
    logic [SLOT_INDEX_W-1:0] source_slot;
    logic                    source_ok    [LINKS][2];
    logic [     LEVEL_W-1:0] source_level [LINKS][2];
    logic [     TOTAL_W-1:0] source_qty_a [LINKS][2];
    logic [     TOTAL_W-1:0] source_qty_b [LINKS][2];
    logic                    read_here;

    assign read_here = advance && head_valid[k];

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        source_slot_valid <= 1'b0;
      end else if (source_slot_valid != read_here) begin
        source_slot_valid <= read_here;
      end
    end

    assign source_valid[k] = source_slot_valid;

    // Source B is on the target side for a front leg, else on the other side
    logic [TOTAL_W-1:0] head_a_total[LINKS] [2];
    logic [TOTAL_W-1:0] head_b_total[LINKS] [2];
    logic               head_front  [LINKS];

    for (genvar j = 0; j < LINKS; j++) begin : g_head
      assign head_a_total[j] = total[link_a_slot[head_slot[k]][j]];
      assign head_b_total[j] = total[link_b_slot[head_slot[k]][j]];
      assign head_front[j]   = link_front[head_slot[k]][j];
    end

    always_ff @(posedge clk) begin
      if (read_here) begin
        source_slot <= head_slot[k];
        for (int j = 0; j < LINKS; j++) begin
          for (int d = 0; d < 2; d++) begin
            source_ok[j][d]    <= link_ok[head_slot[k]][j][d];
            source_level[j][d] <= link_level[head_slot[k]][j][d];
            source_qty_a[j][d] <= head_a_total[j][d];
            source_qty_b[j][d] <= head_b_total[j][head_front[j]?d : 1-d];
          end
        end
      end
    end

    // Better price of two relations, quantities summed at equal price. The
    // four sums of the smaller totals are formed beside their compares, to
    // keep the sum out of the compare path.
    top_value_t top_next [2];
    logic       same_next[2];

    for (genvar d = 0; d < 2; d++) begin : g_top
      logic               a_less        [LINKS];
      logic [TOTAL_W-1:0] link_qty      [LINKS];
      logic [TOTAL_W-1:0] both_qty      [    2] [2];
      logic               second_better;

      for (genvar j = 0; j < LINKS; j++) begin : g_link
        assign a_less[j]   = source_qty_a[j][d] < source_qty_b[j][d];
        assign link_qty[j] = a_less[j] ? source_qty_a[j][d] : source_qty_b[j][d];
      end

      assign both_qty[0][0] = total_sum(source_qty_b[0][d], source_qty_b[1][d]);
      assign both_qty[0][1] = total_sum(source_qty_b[0][d], source_qty_a[1][d]);
      assign both_qty[1][0] = total_sum(source_qty_a[0][d], source_qty_b[1][d]);
      assign both_qty[1][1] = total_sum(source_qty_a[0][d], source_qty_a[1][d]);

      assign second_better = (d == SIDE_BUY) ? (source_level[1][d] > source_level[0][d]) :
          (source_level[1][d] < source_level[0][d]);

      // Compare with the last published top. Every candidate is compared on
      // its own and the result takes the select of top_next, so the compare
      // adds no depth behind the quantity sums.
      top_value_t last_top;
      logic       level_same[LINKS];
      logic       link_same [LINKS];
      logic       both_same [    2] [2];

      assign last_top = last[source_slot][d];

      for (genvar j = 0; j < LINKS; j++) begin : g_same
        logic a_same;
        logic b_same;

        assign level_same[j] = source_level[j][d] == last_top.level;
        assign a_same        = source_qty_a[j][d] == last_top.quantity;
        assign b_same        = source_qty_b[j][d] == last_top.quantity;
        assign link_same[j]  = a_less[j] ? a_same : b_same;
      end

      assign both_same[0][0] = total_sum_equal(
          source_qty_b[0][d], source_qty_b[1][d], last_top.quantity
      );
      assign both_same[0][1] = total_sum_equal(
          source_qty_b[0][d], source_qty_a[1][d], last_top.quantity
      );
      assign both_same[1][0] = total_sum_equal(
          source_qty_a[0][d], source_qty_b[1][d], last_top.quantity
      );
      assign both_same[1][1] = total_sum_equal(
          source_qty_a[0][d], source_qty_a[1][d], last_top.quantity
      );

      always_comb begin
        top_next[d]  = '0;
        same_next[d] = last_top == '0;
        if (source_ok[0][d] && source_ok[1][d] && (source_level[0][d] == source_level[1][d])) begin
          top_next[d] = '{
              exists: 1'b1,
              level: source_level[0][d],
              quantity: both_qty[a_less[0]][a_less[1]]
          };
          same_next[d] = last_top.exists && level_same[0] && both_same[a_less[0]][a_less[1]];
        end else if (source_ok[1][d] && (!source_ok[0][d] || second_better)) begin
          top_next[d]  = '{exists: 1'b1, level: source_level[1][d], quantity: link_qty[1]};
          same_next[d] = last_top.exists && level_same[1] && link_same[1];
        end else if (source_ok[0][d]) begin
          top_next[d]  = '{exists: 1'b1, level: source_level[0][d], quantity: link_qty[0]};
          same_next[d] = last_top.exists && level_same[0] && link_same[0];
        end
      end
    end

    // Tops and their change flags. A slot is read once a step and the two
    // lanes read different slots, so the last top read here is never the
    // one written in the same cycle.
    always_ff @(posedge clk) begin
      if (!rst_n) begin
        top_valid[k] <= 1'b0;
      end else if (top_valid[k] != source_slot_valid) begin
        top_valid[k] <= source_slot_valid;
      end
    end

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        top_changed[k] <= '{default: 1'b0};
      end else if (source_slot_valid || top_valid[k]) begin
        for (int d = 0; d < 2; d++) begin
          top_changed[k][d] <= source_slot_valid && !same_next[d];
        end
      end
    end

    always_ff @(posedge clk) begin
      if (source_slot_valid) begin
        top_slot[k]       <= source_slot;
        top_instrument[k] <= slot_instrument[source_slot];
        for (int d = 0; d < 2; d++) begin
          top_value[k][d] <= top_next[d];
        end
      end
    end
  end

  assign source_any = source_valid[0] || source_valid[1];

  for (genvar s = 0; s < SLOTS; s++) begin : g_last
    for (genvar d = 0; d < 2; d++) begin : g_side
      logic first_here;
      logic second_here;

      assign first_here  = top_changed[0][d] && (top_slot[0] == SLOT_INDEX_W'(s));
      assign second_here = top_changed[1][d] && (top_slot[1] == SLOT_INDEX_W'(s));

      always_ff @(posedge clk) begin
        if (!rst_n) begin
          last[s][d] <= '0;
        end else if (slot_init[s] || first_here || second_here) begin
          last[s][d] <= slot_init[s] ? '0 : first_here ? top_value[0][d] : top_value[1][d];
        end
      end
    end
  end

  // ==========================================================================
  // Event queue
  // ==========================================================================

  // The changed tops of both lanes, in rank order and bid before ask, are
  // paired with the queued ones and leave in the same cycle when go allows.
  // The rest wait in the queue. New heads are read only while the queue has
  // room for every top in flight.
  implied_top_t                queue       [QUEUE_DEPTH];
  logic          [QUEUE_W-1:0] queue_head;
  logic          [QUEUE_W-1:0] queue_tail;
  logic          [COUNT_W-1:0] queue_count;
  implied_top_t                new_top     [TOPS_READ];
  logic                        new_changed [TOPS_READ];
  implied_top_t                new_list    [TOPS_READ];
  implied_top_t                column_top  [TOPS_READ];
  logic          [        2:0] new_count;
  logic          [COUNT_W-1:0] in_flight;
  logic                        finishing;
  logic                        enough_two;
  logic                        exactly_one;
  logic                        at_most_two;
  logic                        pop_two;
  logic                        pop_one;
  logic          [        1:0] pop_count;
  implied_pair_t               pair;

  for (genvar k = 0; k < LANES; k++) begin : g_new_lane
    for (genvar d = 0; d < 2; d++) begin : g_new
      assign new_top[2*k+d] = '{
              quantity: top_value[k][d].quantity,
              level: top_value[k][d].level,
              exists: top_value[k][d].exists,
              side: 1'(d),
              instrument: top_instrument[k]
          };
      assign new_changed[2*k+d] = top_changed[k][d];
    end
  end

  // Changed tops packed to the front
  always_comb begin
    new_count = '0;
    for (int i = 0; i < TOPS_READ; i++) begin
      new_list[i] = '0;
    end
    for (int i = 0; i < TOPS_READ; i++) begin
      if (new_changed[i]) begin
        new_list[new_count[1:0]] = new_top[i];
        new_count = new_count + 3'd1;
      end
    end
  end

  assign finishing = (state == T_PICK) && (read_over || !head_valid[0]) && !source_any;
  assign in_flight = COUNT_W'({source_valid[0], 1'b0}) + COUNT_W'({source_valid[1], 1'b0}) +
      COUNT_W'({top_valid[0], 1'b0}) + COUNT_W'({top_valid[1], 1'b0});
  assign queue_room = (queue_count + in_flight) <= COUNT_W'(QUEUE_DEPTH - TOPS_READ);

  // Queued and new tops together, decoded from both counts
  assign enough_two = (queue_count >= COUNT_W'(2)) || (new_count >= 3'd2) ||
      ((queue_count == COUNT_W'(1)) && (new_count == 3'd1));
  assign exactly_one = ((queue_count == COUNT_W'(1)) && (new_count == 3'd0)) ||
      ((queue_count == COUNT_W'(0)) && (new_count == 3'd1));
  assign at_most_two = ((queue_count == COUNT_W'(0)) && (new_count <= 3'd2)) ||
      ((queue_count == COUNT_W'(1)) && (new_count <= 3'd1)) ||
      ((queue_count == COUNT_W'(2)) && (new_count == 3'd0));

  assign pop_two = busy && go && enough_two;
  assign pop_one = busy && go && finishing && exactly_one;
  assign pop_count = {pop_two, pop_one};

  // Every changed top is written at the tail, also one that leaves at once,
  // and the head steps over the tops that leave. This keeps go and the pop
  // off the entry writes. The room check holds queue_count and the tops in
  // flight within the depth, so these writes never reach an unread entry.
  for (genvar c = 0; c < TOPS_READ; c++) begin : g_column
    assign column_top[c] = new_list[2'(c)-queue_tail[1:0]];
  end

  for (genvar e = 0; e < QUEUE_DEPTH; e++) begin : g_entry
    logic [QUEUE_W-1:0] offset;

    assign offset = QUEUE_W'(e) - queue_tail;

    always_ff @(posedge clk) begin
      if ((offset < QUEUE_W'(TOPS_READ)) && (3'(offset) < new_count)) begin
        queue[e] <= column_top[e%TOPS_READ];
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      queue_tail <= '0;
    end else if (new_count != 3'd0) begin
      queue_tail <= queue_tail + QUEUE_W'(new_count);
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      queue_head <= '0;
    end else if (tops_emit) begin
      queue_head <= queue_head + QUEUE_W'(pop_count);
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      queue_count <= '0;
    end else if ((new_count != 3'd0) || tops_emit) begin
      queue_count <= queue_count + COUNT_W'(new_count) - COUNT_W'(pop_count);
    end
  end

  always_comb begin
    pair       = '0;
    pair.first = (queue_count != '0) ? queue[queue_head] : new_list[0];
    if (pop_two) begin
      pair.two = 1'b1;
      if (queue_count >= COUNT_W'(2)) begin
        pair.second = queue[queue_head+QUEUE_W'(1)];
      end else if (queue_count == COUNT_W'(1)) begin
        pair.second = new_list[0];
      end else begin
        pair.second = new_list[1];
      end
    end
  end

  assign tops_emit = pop_two || pop_one;
  assign tops_evt = implied_top_event(pair, 1'b0);

  // ==========================================================================
  // Step control
  // ==========================================================================

  assign last_two = !read_over && head_valid[0] && few &&
      ((queue_count + in_flight) <= COUNT_W'(QUEUE_DEPTH - 2 * TOPS_READ));

  // Both holds are high in every start cycle asked for by the command
  // engine, when the next command cannot write yet, which keeps tops_owns
  // off the outputs. A quick step holds from its arm, and from its start as
  // any step beside the next command.
  logic external_start;
  logic quick_wait;
  logic step_reads;
  logic step_reads_next;

  assign external_start = (state == T_IDLE) && tops_start;
  assign quick_wait = quick_pend && !quick_start;
  assign step_reads = (quick_start && head_valid[0] && !last_read) ||
      ((state != T_IDLE) && !owned &&
       !((state == T_PICK) && (read_over || !head_valid[0] || last_read)));
  assign step_reads_next = (quick_start && head_valid[0] && !(last_read || last_two)) ||
      ((state != T_IDLE) && !owned &&
       !((state == T_PICK) && (read_over || !head_valid[0] || last_read || last_two)));

  assign tops_hold = quick_wait || external_start || step_reads;
  assign tops_hold_next = quick_wait || external_start || step_reads_next;

  // Set after the last slot read, or at once for a step with no slot
  logic read_over_next;

  assign read_over_next = (state_next == T_PICK) &&
      (read_over || last_read || ((state == T_PICK) && !head_valid[0]));

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      read_over <= 1'b0;
    end else if (read_over != read_over_next) begin
      read_over <= read_over_next;
    end
  end

  // A fetch that reads leaves one cycle for its data to reach the totals
  // before the first head is read
  tops_state_e after_issue;

  always_comb begin
    if (next_found) begin
      after_issue = next_look ? T_FETCH_LOOK : T_FETCH;
    end else begin
      after_issue = fetch_read ? T_SETTLE : T_PICK;
    end
  end

  // The end waits for go, so that it follows every event queued ahead of
  // the step, and may come with the last event. An owned step clears its
  // marks at the end, to drop the marks of its own fetches. A step beside
  // the next command clears them at its start, because that command may
  // mark slots again before the end.
  assign tops_done   = finishing && at_most_two && go;
  assign marks_clear = (owned && tops_done) || (starting && !(tops_owns && !quick_start));

  always_comb begin
    state_next = state;
    case (state)
      T_IDLE: begin
        if (starting) begin
          if (!fetch_valid) begin
            state_next = T_PICK;
          end else if (fetch_look) begin
            state_next = T_FETCH_LOOK;
          end else begin
            state_next = after_issue;
          end
        end
      end
      T_FETCH:      state_next = after_issue;
      T_FETCH_LOOK: state_next = T_FETCH;
      T_SETTLE:     state_next = T_PICK;
      default: begin
        if (tops_done) begin
          state_next = T_IDLE;
        end
      end
    endcase
  end

endmodule
