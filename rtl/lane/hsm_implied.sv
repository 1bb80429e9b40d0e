// ============================================================================
// hsm_implied.sv : relation copy, book copy and implied candidates
// ============================================================================

// Each slot keeps its own copy of the best price of every source book of
// its relations, so the candidate of a slot is formed from its own flops and
// no slot reads another through a 64-way select in the candidate path.
module hsm_implied
  import hsm_pkg::*;
  import hsm_lane_pkg::*;
#(
    parameter int LANE_INSTRUMENTS = 256,
    parameter int SLOTS            = RELATION_SLOTS
) (
    input  logic                  clk,
    input  logic                  rst_n,
    input  logic                  cfg_relation,
    input  relation_cfg_t         cfg_rel,
           hsm_implied_if.implied port,
           hsm_ladder_if.monitor  book,
    output logic                  quiet
);

  localparam int SLOT_INDEX_W = $clog2(SLOTS);
  localparam int LINKS = 2;
  localparam int SUM_W = LEVEL_W + 6;
  localparam int BIAS_W = REL_OFFSET_W + 1;

  localparam int MEMBER_SPREAD = 0;
  localparam int MEMBER_FRONT = 1;
  localparam int MEMBER_BACK = 2;

  // ==========================================================================
  // Slot state
  // ==========================================================================

  // Relation copy
  logic                              slot_used         [SLOTS];
  logic          [LOCAL_INSTR_W-1:0] slot_local        [SLOTS];
  logic          [      INSTR_W-1:0] slot_instrument   [SLOTS];
  logic                              slot_open         [SLOTS];
  logic                              link_valid        [SLOTS] [LINKS];
  logic                              link_front        [SLOTS] [LINKS];
  logic          [LOCAL_INSTR_W-1:0] link_a_local      [SLOTS] [LINKS];
  logic          [LOCAL_INSTR_W-1:0] link_b_local      [SLOTS] [LINKS];
  logic          [ SLOT_INDEX_W-1:0] link_a_slot       [SLOTS] [LINKS];
  logic          [ SLOT_INDEX_W-1:0] link_b_slot       [SLOTS] [LINKS];
  logic          [      INSTR_W-1:0] link_a_instrument [SLOTS] [LINKS];
  logic          [      INSTR_W-1:0] link_b_instrument [SLOTS] [LINKS];
  logic          [      PRICE_W-1:0] link_a_base       [SLOTS] [LINKS];
  logic          [      PRICE_W-1:0] link_b_base       [SLOTS] [LINKS];
  logic signed   [   REL_OFFSET_W:0] link_bias         [SLOTS] [LINKS];
  logic                              link_a_open       [SLOTS] [LINKS];
  logic                              link_b_open       [SLOTS] [LINKS];
  logic                              link_active       [SLOTS] [LINKS];
  logic                              link_mark         [SLOTS] [LINKS];
  logic                              prefer_second     [SLOTS];

  // Book copy, own sides and the sides of both sources of each link
  best_t                             best              [SLOTS] [    2];
  logic                              best_known        [SLOTS] [    2];
  logic                              total_known       [SLOTS] [    2];
  logic          [      TOTAL_W-1:0] total             [SLOTS] [    2];
  best_t                             copy_a            [SLOTS] [LINKS] [2];
  best_t                             copy_b            [SLOTS] [LINKS] [2];

  // Implied price of each link, and the registered candidates
  logic                              link_ok           [SLOTS] [LINKS] [2];
  logic          [      LEVEL_W-1:0] link_level        [SLOTS] [LINKS] [2];
  logic                              cand_valid_q      [SLOTS] [    2];
  logic          [      LEVEL_W-1:0] cand_level_q      [SLOTS] [    2];
  logic                              cand_link_q       [SLOTS] [    2];

  logic          [        SLOTS-1:0] touched;
  logic          [        SLOTS-1:0] own_touched;
  logic          [        SLOTS-1:0] slot_init;
  logic          [        SLOTS-1:0] slot_free;
  logic                              marks_clear;
  logic                              dirty_next;
  logic                              tops_busy;

  // ==========================================================================
  // Relation writes
  // ==========================================================================

  // The links take the local indices, the spread number and the offset
  /* verilator lint_off UNUSEDSIGNAL */
  relation_cfg_t                     rel;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                              cfg_idle;
  logic                              cfg_link;
  logic                              cfg_match;
  logic                              cfg_remove;
  logic          [ SLOT_INDEX_W-1:0] member_slot       [    3];
  logic          [        SLOTS-1:0] member_hot        [    3];
  logic          [        SLOTS-1:0] spread_below;
  logic          [LOCAL_INSTR_W-1:0] member_local;
  logic          [      INSTR_W-1:0] member_instrument;
  logic          [ SLOT_INDEX_W-1:0] rank              [SLOTS];

  hsm_implied_config #(
      .LANE_INSTRUMENTS(LANE_INSTRUMENTS),
      .SLOTS           (SLOTS),
      .SLOT_INDEX_W    (SLOT_INDEX_W)
  ) u_config (
      .clk              (clk),
      .rst_n            (rst_n),
      .cfg_relation     (cfg_relation),
      .cfg_rel          (cfg_rel),
      .slot_used        (slot_used),
      .slot_local       (slot_local),
      .slot_instrument  (slot_instrument),
      .slot_free        (slot_free),
      .rel              (rel),
      .cfg_idle         (cfg_idle),
      .cfg_link         (cfg_link),
      .cfg_match        (cfg_match),
      .cfg_remove       (cfg_remove),
      .member_slot      (member_slot),
      .member_hot       (member_hot),
      .spread_below     (spread_below),
      .member_local     (member_local),
      .member_instrument(member_instrument),
      .slot_init        (slot_init),
      .rank             (rank),
      .related          (port.related)
  );

  // ==========================================================================
  // Book snoop
  // ==========================================================================

  // Best updates come from the engines and, during a tops step, from the
  // fetched best prices. The two never meet in one cycle, because the book
  // is not written during a step, so the bus is steered by the step state
  // and the late best_write only qualifies it.
  logic                      stepping;
  logic                      fetch_update;
  logic  [LOCAL_INSTR_W-1:0] fetch_update_instr;
  logic                      fetch_update_side;
  best_t                     fetch_update_value;

  logic                      best_bus;
  logic  [LOCAL_INSTR_W-1:0] best_bus_instr;
  best_t                     best_bus_value;

  assign best_bus       = book.best_write || fetch_update;
  assign best_bus_instr = stepping ? fetch_update_instr : book.best_write_instr;
  assign best_bus_value = stepping ? fetch_update_value : book.best_write_value;

  // Every instrument compare of the bus is made against the port and the
  // fetched update apart, and the step state picks one result. A select
  // ahead of the compares put the late port behind two wide fan-outs on the
  // way to every slot.
  logic [1:0] book_side_hot;
  logic [1:0] fetch_side_hot;

  assign book_side_hot  = best_bus ? {book.best_write_side, !book.best_write_side} : 2'b00;
  assign fetch_side_hot = best_bus ? {fetch_update_side, !fetch_update_side} : 2'b00;

  // Level reads give their data in the next cycle. A read under
  // read_occupied is made only when its level is occupied, as in the ladder.
  // Reads of instruments without a slot are not held, so traffic without
  // relations loads none of these registers.
  logic                     level_read;
  logic                     read_pending;
  logic [LOCAL_INSTR_W-1:0] read_pending_instr;
  logic                     read_pending_side;
  logic [      LEVEL_W-1:0] read_pending_level;

  assign level_read = ((book.read || (book.read_occupied && book.row_occupied)) &&
                       port.related[book.read_instr]) || port.fetch_read;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      read_pending <= 1'b0;
    end else if (read_pending != level_read) begin
      read_pending <= level_read;
    end
  end

  always_ff @(posedge clk) begin
    if (level_read) begin
      read_pending_instr <= port.fetch_read ? port.fetch_instr : book.read_instr;
      read_pending_side  <= port.fetch_read ? port.fetch_side : book.read_side;
      read_pending_level <= port.fetch_read ? port.fetch_level : book.read_level;
    end
  end

  // Level write and read at the new best, by side and for every slot alike.
  // One flag per side halves the load of each on the way to the totals.
  logic       write_at_level;
  logic       read_at_level;
  logic [1:0] write_at_bus;
  logic [1:0] read_at_bus;

  always_comb begin
    if (stepping) begin
      write_at_level = fetch_update_value.valid && (book.write_level == fetch_update_value.level);
      read_at_level = fetch_update_value.valid &&
          (read_pending_level == fetch_update_value.level);
    end else begin
      write_at_level = book.best_write_value.valid &&
          (book.write_level == book.best_write_value.level);
      read_at_level = book.best_write_value.valid &&
          (read_pending_level == book.best_write_value.level);
    end
  end

  assign write_at_bus = write_at_level ? {book.write_side, !book.write_side} : 2'b00;
  assign read_at_bus  = read_at_level ? {read_pending_side, !read_pending_side} : 2'b00;

  // ==========================================================================
  // Own sides
  // ==========================================================================

  logic                     best_change;
  logic                     write_change;
  logic                     read_change;
  logic [LOCAL_INSTR_W-1:0] best_change_instr;
  logic [LOCAL_INSTR_W-1:0] write_change_instr;
  logic [LOCAL_INSTR_W-1:0] read_change_instr;
  logic                     own_change         [SLOTS];
  logic [        SLOTS-1:0] unknown_set;
  logic [              1:0] best_bus_hit       [SLOTS];

  hsm_implied_sides #(
      .SLOTS(SLOTS)
  ) u_sides (
      .clk               (clk),
      .rst_n             (rst_n),
      .best_bus_instr    (best_bus_instr),
      .best_bus_hit      (best_bus_hit),
      .best_bus_value    (best_bus_value),
      .write_at_bus      (write_at_bus),
      .read_at_bus       (read_at_bus),
      .book_write        (book.write),
      .book_write_instr  (book.write_instr),
      .book_write_side   (book.write_side),
      .book_write_level  (book.write_level),
      .book_write_visible(book.write_entry.visible),
      .book_read_visible (book.read_entry.visible),
      .read_pending      (read_pending),
      .read_pending_instr(read_pending_instr),
      .read_pending_side (read_pending_side),
      .read_pending_level(read_pending_level),
      .slot_used         (slot_used),
      .slot_local        (slot_local),
      .slot_init         (slot_init),
      .unknown_set       (unknown_set),
      .best              (best),
      .best_known        (best_known),
      .total_known       (total_known),
      .total             (total),
      .own_change        (own_change),
      .best_change       (best_change),
      .write_change      (write_change),
      .read_change       (read_change),
      .best_change_instr (best_change_instr),
      .write_change_instr(write_change_instr),
      .read_change_instr (read_change_instr)
  );

  // ==========================================================================
  // Implied price sum
  // ==========================================================================

  // Three operands and a carry in, through one carry-save stage and a prefix
  // adder. Inside the whole lane, synthesis built the written sum as a chain
  // of full adders that missed the clock before repair.
  function automatic logic [SUM_W-1:0] price_sum(logic [SUM_W-1:0] first,
                                                 logic [SUM_W-1:0] second,
                                                 logic [SUM_W-1:0] third, logic carry_in);
    logic [SUM_W-1:0] partial;
    logic [SUM_W-1:0] carries;
    logic [SUM_W-1:0] half_sum;
    logic [SUM_W-1:0] carry_out;
    logic [SUM_W-1:0] pass;

    partial   = first ^ second ^ third;
    carries   = {(first[SUM_W-2:0] & second[SUM_W-2:0]) | (first[SUM_W-2:0] & third[SUM_W-2:0]) |
                 (second[SUM_W-2:0] & third[SUM_W-2:0]), carry_in};
    half_sum  = partial ^ carries;
    carry_out = partial & carries;
    pass      = half_sum;
    for (int span = 1; span < SUM_W; span = 2 * span) begin
      carry_out = carry_out | (pass & (carry_out << span));
      pass      = pass & (pass << span);
    end
    return half_sum ^ (carry_out << 1);
  endfunction

  // ==========================================================================
  // Slots
  // ==========================================================================

  logic [SLOTS-1:0] slot_held;
  logic [SLOTS-1:0] slot_fresh;

  for (genvar s = 0; s < SLOTS; s++) begin : g_slot
    logic own_phase;
    logic open_next;
    logic free_now;
    logic link_add;
    logic link_index;
    logic link_match[LINKS];
    logic drop_q[LINKS];
    logic link_drop[LINKS];
    logic active_next[LINKS];
    logic a_open_next[LINKS];
    logic b_open_next[LINKS];
    logic mark_set[LINKS];
    logic mark_held[LINKS];
    logic mark_fresh[LINKS];
    logic mark_next[LINKS];
    logic own_set[LINKS];
    logic own_held;
    logic own_fresh;
    logic own_mark_next;

    logic book_own;
    logic fetch_own;

    assign book_own  = book.best_write_instr == slot_local[s];
    assign fetch_own = fetch_update_instr == slot_local[s];
    assign best_bus_hit[s] = stepping ? (fetch_own ? fetch_side_hot : 2'b00) :
        (book_own ? book_side_hot : 2'b00);

    assign own_phase = port.phase_write && (port.phase_instr == slot_local[s]);
    assign open_next = own_phase ? port.phase_open : slot_open[s];

    // Relation copy
    assign link_add = cfg_link && slot_used[s] &&
        (member_hot[MEMBER_SPREAD][s] || member_hot[MEMBER_FRONT][s] ||
         member_hot[MEMBER_BACK][s]);
    assign link_index = link_valid[s][0];

    // Links of a removal, matched a cycle before the drop
    for (genvar j = 0; j < LINKS; j++) begin : g_drop
      assign link_match[j] = slot_used[s] && link_valid[s][j] &&
          (((slot_local[s] == rel.spread_local) && (j == 0)) ||
           ((slot_local[s] == rel.front_local) && link_front[s][j] &&
            (link_a_local[s][j] == rel.spread_local)) ||
           ((slot_local[s] == rel.back_local) && !link_front[s][j] &&
            (link_b_local[s][j] == rel.spread_local)));

      always_ff @(posedge clk) begin
        if (cfg_match) begin
          drop_q[j] <= link_match[j];
        end
      end

      assign link_drop[j] = cfg_remove && drop_q[j];
    end

    assign free_now = slot_used[s] && (link_drop[0] || !link_valid[s][0]) &&
        (link_drop[1] || !link_valid[s][1]) && (link_drop[0] || link_drop[1]);

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        slot_used[s] <= 1'b0;
      end else if (slot_init[s] || free_now) begin
        slot_used[s] <= slot_init[s];
      end
    end

    always_ff @(posedge clk) begin
      if (slot_init[s]) begin
        slot_local[s]      <= member_local;
        slot_instrument[s] <= member_instrument;
      end
    end

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        slot_open[s] <= 1'b0;
      end else if (slot_init[s] || (own_phase && slot_used[s] && (open_next != slot_open[s]))) begin
        slot_open[s] <= !slot_init[s] && open_next;
      end
    end

    for (genvar j = 0; j < LINKS; j++) begin : g_link
      logic       add_here;
      logic [1:0] a_hit;
      logic [1:0] b_hit;
      logic       source_change;
      logic       open_change;

      assign add_here = link_add && (link_index == 1'(j));

      always_ff @(posedge clk) begin
        if (!rst_n) begin
          link_valid[s][j] <= 1'b0;
        end else if (add_here || link_drop[j] || slot_init[s]) begin
          link_valid[s][j] <= add_here;
        end
      end

      // A spread takes front and back. The front takes spread and back,
      // the back takes front and spread.
      always_ff @(posedge clk) begin
        if (add_here) begin
          if (member_hot[MEMBER_SPREAD][s]) begin
            link_front[s][j]        <= 1'b0;
            link_a_local[s][j]      <= rel.front_local;
            link_b_local[s][j]      <= rel.back_local;
            link_a_slot[s][j]       <= member_slot[MEMBER_FRONT];
            link_b_slot[s][j]       <= member_slot[MEMBER_BACK];
            link_a_instrument[s][j] <= rel.front;
            link_b_instrument[s][j] <= rel.back;
            link_a_base[s][j]       <= rel.front_base;
            link_b_base[s][j]       <= rel.back_base;
            link_bias[s][j]         <= BIAS_W'(rel.offset);
          end else if (member_hot[MEMBER_FRONT][s]) begin
            link_front[s][j]        <= 1'b1;
            link_a_local[s][j]      <= rel.spread_local;
            link_b_local[s][j]      <= rel.back_local;
            link_a_slot[s][j]       <= member_slot[MEMBER_SPREAD];
            link_b_slot[s][j]       <= member_slot[MEMBER_BACK];
            link_a_instrument[s][j] <= rel.spread;
            link_b_instrument[s][j] <= rel.back;
            link_a_base[s][j]       <= rel.spread_base;
            link_b_base[s][j]       <= rel.back_base;
            link_bias[s][j]         <= -BIAS_W'(rel.offset);
          end else begin
            link_front[s][j]        <= 1'b0;
            link_a_local[s][j]      <= rel.front_local;
            link_b_local[s][j]      <= rel.spread_local;
            link_a_slot[s][j]       <= member_slot[MEMBER_FRONT];
            link_b_slot[s][j]       <= member_slot[MEMBER_SPREAD];
            link_a_instrument[s][j] <= rel.front;
            link_b_instrument[s][j] <= rel.spread;
            link_a_base[s][j]       <= rel.front_base;
            link_b_base[s][j]       <= rel.spread_base;
            link_bias[s][j]         <= BIAS_W'(rel.offset);
          end
        end
      end

      // Phase of both sources
      assign a_open_next[j] = (port.phase_write && (port.phase_instr == link_a_local[s][j])) ?
          port.phase_open : link_a_open[s][j];
      assign b_open_next[j] = (port.phase_write && (port.phase_instr == link_b_local[s][j])) ?
          port.phase_open : link_b_open[s][j];

      assign open_change = (a_open_next[j] != link_a_open[s][j]) ||
          (b_open_next[j] != link_b_open[s][j]);

      always_ff @(posedge clk) begin
        if (!rst_n) begin
          link_a_open[s][j] <= 1'b0;
          link_b_open[s][j] <= 1'b0;
        end else if (add_here || (link_valid[s][j] && open_change)) begin
          link_a_open[s][j] <= !add_here && a_open_next[j];
          link_b_open[s][j] <= !add_here && b_open_next[j];
        end
      end

      assign active_next[j] = link_valid[s][j] && !add_here && !link_drop[j] && open_next &&
          a_open_next[j] && b_open_next[j];

      always_ff @(posedge clk) begin
        if (!rst_n) begin
          link_active[s][j] <= 1'b0;
        end else if (link_active[s][j] != active_next[j]) begin
          link_active[s][j] <= active_next[j];
        end
      end

      // Source copies. A copy loads on every hit, also with its own value,
      // which keeps the value compare off the enable.
      always_comb begin
        a_hit = '0;
        b_hit = '0;
        if (link_valid[s][j] && stepping) begin
          a_hit = (fetch_update_instr == link_a_local[s][j]) ? fetch_side_hot : 2'b00;
          b_hit = (fetch_update_instr == link_b_local[s][j]) ? fetch_side_hot : 2'b00;
        end else if (link_valid[s][j]) begin
          a_hit = (book.best_write_instr == link_a_local[s][j]) ? book_side_hot : 2'b00;
          b_hit = (book.best_write_instr == link_b_local[s][j]) ? book_side_hot : 2'b00;
        end
      end

      for (genvar d = 0; d < 2; d++) begin : g_copy
        always_ff @(posedge clk) begin
          if (!rst_n) begin
            copy_a[s][j][d] <= '0;
          end else if (add_here || a_hit[d]) begin
            copy_a[s][j][d] <= add_here ? '0 : best_bus_value;
          end
        end

        always_ff @(posedge clk) begin
          if (!rst_n) begin
            copy_b[s][j][d] <= '0;
          end else if (add_here || b_hit[d]) begin
            copy_b[s][j][d] <= add_here ? '0 : best_bus_value;
          end
        end
      end

      // Marks. A change of the own book leaves the slot's own tops as they
      // were, so it only marks the slot for the fetch of its unknown sides.
      assign source_change =
          (best_change && ((best_change_instr == link_a_local[s][j]) ||
                           (best_change_instr == link_b_local[s][j]))) ||
          (write_change && ((write_change_instr == link_a_local[s][j]) ||
                            (write_change_instr == link_b_local[s][j]))) ||
          (read_change && ((read_change_instr == link_a_local[s][j]) ||
                           (read_change_instr == link_b_local[s][j])));

      assign mark_set[j] = link_valid[s][j] && !add_here && !link_drop[j] &&
          ((link_active[s][j] && source_change) || (active_next[j] != link_active[s][j]));

      assign own_set[j] = link_valid[s][j] && !add_here && !link_drop[j] && link_active[s][j] &&
          own_change[s];

      // Next mark without and with a clear
      assign mark_held[j] = !(add_here || link_drop[j] || slot_init[s]) &&
          (link_mark[s][j] || mark_set[j]);
      assign mark_fresh[j] = !(add_here || link_drop[j] || slot_init[s]) && mark_set[j];
      assign mark_next[j] = marks_clear ? mark_fresh[j] : mark_held[j];

      always_ff @(posedge clk) begin
        if (!rst_n) begin
          link_mark[s][j] <= 1'b0;
        end else if (link_mark[s][j] != mark_next[j]) begin
          link_mark[s][j] <= mark_next[j];
        end
      end
    end

    assign own_held = !(slot_init[s] || free_now) && (own_touched[s] || own_set[0] || own_set[1]);
    assign own_fresh = !(slot_init[s] || free_now) && (own_set[0] || own_set[1]);
    assign own_mark_next = marks_clear ? own_fresh : own_held;

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        own_touched[s] <= 1'b0;
      end else if (own_touched[s] != own_mark_next) begin
        own_touched[s] <= own_mark_next;
      end
    end

    assign slot_held[s] = mark_held[0] || mark_held[1] || own_held;
    assign slot_fresh[s] = mark_fresh[0] || mark_fresh[1] || own_fresh;
    assign slot_free[s] = free_now;
    assign touched[s] = link_mark[s][0] || link_mark[s][1];

    // A change of activity leaves the own sides to be fetched
    assign unknown_set[s] = (link_valid[s][0] && (active_next[0] != link_active[s][0])) ||
        (link_valid[s][1] && (active_next[1] != link_active[s][1]));

    // Ties of two relations go to the spread with the lower instrument
    // number, which is fixed when the second relation is added
    logic held;
    logic held_lower;

    assign held = !link_index;
    assign held_lower = link_front[s][held] ? spread_below[link_a_slot[s][held]] :
        spread_below[link_b_slot[s][held]];

    always_ff @(posedge clk) begin
      if (link_add && link_valid[s][held]) begin
        prefer_second[s] <= link_index ? !held_lower : held_lower;
      end
    end

    // ========================================================================
    // Implied prices
    // ========================================================================

    // A front leg takes the sum of its sources less the offset, a spread or
    // back leg their difference plus the offset. Source A is on the target
    // side, and so is source B for a front leg. The bias holds the offset
    // with the sign of the leg, which keeps link_front off most adder inputs.
    for (genvar j = 0; j < LINKS; j++) begin : g_price
      for (genvar d = 0; d < 2; d++) begin : g_target
        best_t            source_a;
        best_t            source_same;
        best_t            source_other;
        logic [SUM_W-1:0] sum;
        logic             sources_valid;

        assign source_a     = copy_a[s][j][d];
        assign source_same  = copy_b[s][j][d];
        assign source_other = copy_b[s][j][1-d];

        logic [SUM_W-1:0] source_b;

        assign source_b = link_front[s][j] ? SUM_W'(source_same.level) :
            ~SUM_W'(source_other.level);
        assign sum = price_sum(SUM_W'(source_a.level), source_b, SUM_W'(link_bias[s][j]),
                               !link_front[s][j]);

        assign sources_valid = source_a.valid &&
            (link_front[s][j] ? source_same.valid : source_other.valid);

        assign link_ok[s][j][d] = link_valid[s][j] && link_active[s][j] && sources_valid &&
            (sum[SUM_W-1:LEVEL_W] == '0);
        assign link_level[s][j][d] = sum[LEVEL_W-1:0];
      end
    end

    // Candidates, bids higher and asks lower are better
    for (genvar d = 0; d < 2; d++) begin : g_cand
      logic               take_second;
      logic               any_valid;
      logic [LEVEL_W-1:0] level_next;
      logic               second_better;
      logic               cand_load;

      assign second_better = (d == 0) ? (link_level[s][1][d] > link_level[s][0][d]) :
          (link_level[s][1][d] < link_level[s][0][d]);
      assign take_second = link_ok[s][1][d] && (!link_ok[s][0][d] || second_better ||
          ((link_level[s][1][d] == link_level[s][0][d]) && prefer_second[s]));
      assign any_valid = link_ok[s][0][d] || link_ok[s][1][d];
      assign level_next = !any_valid ? '0 : take_second ? link_level[s][1][d] : link_level[s][0][d];

      // The enable is taken from flops, not from the new candidate. A link
      // without activity has no candidate, and an invalid candidate is held
      // as zero, so a candidate that loads only while it is valid or a link
      // is active takes the same values as one that loads on every change.
      assign cand_load = cand_valid_q[s][d] || link_active[s][0] || link_active[s][1];

      always_ff @(posedge clk) begin
        if (!rst_n) begin
          cand_valid_q[s][d] <= 1'b0;
          cand_level_q[s][d] <= '0;
          cand_link_q[s][d]  <= 1'b0;
        end else if (cand_load) begin
          cand_valid_q[s][d] <= any_valid;
          cand_level_q[s][d] <= level_next;
          cand_link_q[s][d]  <= any_valid && take_second;
        end
      end
    end
  end

  // ==========================================================================
  // Lookup and sweep candidate
  // ==========================================================================

  hsm_implied_look #(
      .SLOTS(SLOTS),
      .LINKS(LINKS)
  ) u_look (
      .clk              (clk),
      .rst_n            (rst_n),
      .look_instr       (port.look_instr),
      .look_side        (port.look_side),
      .look_valid       (port.look_valid),
      .look_level       (port.look_level),
      .cand_instr       (port.cand_instr),
      .cand_side        (port.cand_side),
      .cand_valid       (port.cand_valid),
      .cand_level       (port.cand_level),
      .cand_source      (port.cand_source),
      .slot_used        (slot_used),
      .slot_local       (slot_local),
      .link_front       (link_front),
      .link_a_local     (link_a_local),
      .link_b_local     (link_b_local),
      .link_a_instrument(link_a_instrument),
      .link_b_instrument(link_b_instrument),
      .link_a_base      (link_a_base),
      .link_b_base      (link_b_base),
      .copy_a           (copy_a),
      .copy_b           (copy_b),
      .cand_valid_q     (cand_valid_q),
      .cand_level_q     (cand_level_q),
      .cand_link_q      (cand_link_q)
  );

  // ==========================================================================
  // Dirty flag
  // ==========================================================================

  // Both reductions are made without marks_clear, which comes late from the
  // compare of the tops step and only picks one of them.
  assign dirty_next = marks_clear ? (|slot_fresh) : (|slot_held);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      port.dirty <= 1'b0;
    end else if (port.dirty != dirty_next) begin
      port.dirty <= dirty_next;
    end
  end

  // ==========================================================================
  // Tops step
  // ==========================================================================

  hsm_implied_tops #(
      .SLOTS       (SLOTS),
      .SLOT_INDEX_W(SLOT_INDEX_W),
      .LINKS       (LINKS)
  ) u_tops (
      .clk               (clk),
      .rst_n             (rst_n),
      .go                (port.go),
      .tops_start        (port.tops_start),
      .tops_owns         (port.tops_owns),
      .quick_arm         (port.quick_arm),
      .quick_instr       (port.quick_instr),
      .tops_done         (port.tops_done),
      .tops_fetch        (port.tops_fetch),
      .tops_hold         (port.tops_hold),
      .tops_hold_next    (port.tops_hold_next),
      .tops_emit         (port.tops_emit),
      .tops_evt          (port.tops_evt),
      .fetch_read        (port.fetch_read),
      .fetch_instr       (port.fetch_instr),
      .fetch_side        (port.fetch_side),
      .fetch_level       (port.fetch_level),
      .book_best_buy     (book.best_buy),
      .book_best_sell    (book.best_sell),
      .fetch_update      (fetch_update),
      .fetch_update_instr(fetch_update_instr),
      .fetch_update_side (fetch_update_side),
      .fetch_update_value(fetch_update_value),
      .touched           (touched),
      .own_touched       (own_touched),
      .slot_init         (slot_init),
      .slot_local        (slot_local),
      .slot_used         (slot_used),
      .slot_instrument   (slot_instrument),
      .rank              (rank),
      .best              (best),
      .best_known        (best_known),
      .total_known       (total_known),
      .total             (total),
      .link_valid        (link_valid),
      .link_front        (link_front),
      .link_a_slot       (link_a_slot),
      .link_b_slot       (link_b_slot),
      .link_ok           (link_ok),
      .link_level        (link_level),
      .marks_clear       (marks_clear),
      .stepping          (stepping),
      .busy              (tops_busy)
  );

  // ==========================================================================
  // Settled flag
  // ==========================================================================

  // A change seen on the ports sets a change flag in the next cycle and the
  // marks one cycle later, and a best write reaches the candidates in the
  // same two cycles. A cycle without flags, pending read data or a phase
  // write in the cycle before therefore has marks, dirty and candidates
  // that reflect every earlier change.
  logic change_pending;
  logic phase_seen;

  always_comb begin
    change_pending = best_change || write_change || read_change;
    for (int s = 0; s < SLOTS; s++) change_pending = change_pending || own_change[s];
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      phase_seen <= 1'b0;
    end else if (phase_seen != port.phase_write) begin
      phase_seen <= port.phase_write;
    end
  end

  assign port.settled = !read_pending && !change_pending && !phase_seen;

  assign quiet = !port.dirty && !tops_busy && cfg_idle && port.settled && !port.tops_owed;

endmodule
