// ============================================================================
// tb_implied.sv : implied unit against a book and relation model
// ============================================================================

module tb_implied
  import hsm_pkg::*;
  import hsm_lane_pkg::*;
#(
    parameter int INSTRUMENTS = 64
);

  localparam int LEVELS = 256;
  localparam int TOPS_WATCHDOG = 20_000;
  localparam int CFG_SPACING = 8;
  localparam int BEST_W = $bits(best_t);

  // The command engine starts a step only once the unit has seen every
  // change: a write shows after CAND_LATENCY cycles, a read one cycle later,
  // and the engine decides a cycle before the start
  localparam int START_AFTER_WRITE = CAND_LATENCY + 1;
  localparam int START_AFTER_READ = CAND_LATENCY + 2;

  // Step budgets of the strip case at full go
  localparam int STEP_BUDGET = 4;
  localparam int STEP_BUDGET_FETCH = 6;
  // A quick step starts two cycles after the write that arms it
  localparam int QUICK_BUDGET = STEP_BUDGET + 2;

  // Tops queue of the step. Without a fetch every slot of a step is read
  // and compared within QUEUE_PROOF_CYCLES unless the queue is full, so a
  // step that still owes more than QUEUE_PROOF_TOPS tops by then has
  // stalled its slot reads on a full queue.
  localparam int TOPS_QUEUE = 16;
  localparam int QUEUE_PROOF_CYCLES = RELATION_SLOTS / 2 + 8;
  localparam int QUEUE_PROOF_TOPS = TOPS_QUEUE + 4;

  logic          clk = 1'b0;
  logic          rst_n = 1'b0;

  // ==========================================================================
  // Unit under test
  // ==========================================================================

  logic          cfg_relation;
  relation_cfg_t cfg_rel;
  logic          quiet;

  hsm_implied_if port ();
  hsm_ladder_if book ();

  hsm_implied #(
      .LANE_INSTRUMENTS(INSTRUMENTS)
  ) u_dut (
      .clk         (clk),
      .rst_n       (rst_n),
      .cfg_relation(cfg_relation),
      .cfg_rel     (cfg_rel),
      .port        (port),
      .book        (book),
      .quiet       (quiet)
  );

  // Cycle of the last change, for the start of a tops step
  longint cycle_now = 0;
  longint last_write_at = -100;
  longint last_read_at = -100;

  // The clock is stepped by the test, so that the combinational outputs can
  // be probed for many instruments between two edges
  // Tops events and done pulses belong inside a step
  bit in_step = 1'b0;

  task automatic tick();
    #1;
    check_named();
    if (rst_n && !in_step && port.tops_emit === 1'b1) begin
      fail($sformatf("implied top event outside a step: %s",
                     pair_text(event_implied_pair(port.tops_evt))));
    end
    if (rst_n && !in_step && port.tops_done === 1'b1) fail("tops done outside a step");
    clk = 1'b1;
    #1 clk = 1'b0;
    cycle_now++;
  endtask

  int errors = 0;
  bit trace = 1'b0;

  task automatic fail(string text);
    errors++;
    if (errors <= 40) $display("ERROR: %0t %s", $time, text);
  endtask

  // The unit lists the slots of a quick step from quick_instr two cycles
  // before the arm, so the bench must not arm one on an instrument it has
  // only just named
  logic [LOCAL_INSTR_W-1:0] named_before[2];

  task automatic check_named();
    if (rst_n && port.quick_arm === 1'b1 &&
        (port.quick_instr !== named_before[0] || port.quick_instr !== named_before[1])) begin
      errors++;
      $error("%0t quick arm on instrument %0d, named %0d and %0d the two cycles before", $time,
             port.quick_instr, named_before[1], named_before[0]);
    end
    named_before[1] = named_before[0];
    named_before[0] = port.quick_instr;
  endtask

  // ==========================================================================
  // Model
  // ==========================================================================

  typedef struct {
    int spread;
    int front;
    int back;
    int offset;
  } relation_t;

  typedef struct {
    bit     exists;
    int     level;
    longint quantity;
  } top_t;

  typedef struct {
    bit valid;
    int level;
  } side_best_t;

  typedef struct {
    bit valid;
    int level;
    int spread_global;
    int instr[2];
    bit side[2];
    int source_level[2];
  } candidate_t;

  relation_t  relations            [          $];
  int         global_of            [INSTRUMENTS];
  longint     base_of              [INSTRUMENTS];
  bit         open_of              [INSTRUMENTS];
  longint     level_total          [INSTRUMENTS] [2] [LEVELS];
  side_best_t model_best           [INSTRUMENTS] [2];
  top_t       last_top             [INSTRUMENTS] [2];
  bit         expect_dirty;
  bit         fetch_due;

  // Statistics
  int         ops_count = 0;
  int         probe_count = 0;
  int         cand_seen = 0;
  int         tops_steps = 0;
  int         tops_seen = 0;
  int         tie_seen = 0;
  int         sum_seen = 0;
  int         fetch_reads = 0;
  int         fetch_total = 0;
  int         fetch_looks = 0;
  int         config_count = 0;
  int         last_step_cycles = 0;
  int         longest_step = 0;
  int         widest_step = 0;
  int         last_step_slots = 0;
  int         odd_steps = 0;
  int         deepest_backlog = 0;
  int         go_low_owed = 0;
  int         queue_full_steps = 0;
  int         slot_steps[RELATION_SLOTS+1];

  function automatic int saturate_offset(longint value);
    if (value > 2047) return 2047;
    if (value < -2048) return -2048;
    return int'(value);
  endfunction

  function automatic bit holds_slot(int instr);
    foreach (relations[r]) begin
      if (relations[r].spread == instr || relations[r].front == instr || relations[r].back == instr)
        return 1'b1;
    end
    return 1'b0;
  endfunction

  function automatic int slots_used();
    int count = 0;
    for (int i = 0; i < INSTRUMENTS; i++) if (holds_slot(i)) count++;
    return count;
  endfunction

  function automatic bit is_spread(int instr);
    foreach (relations[r]) if (relations[r].spread == instr) return 1'b1;
    return 1'b0;
  endfunction

  function automatic int spreads_of(int instr);
    int count = 0;
    foreach (relations[r]) if (relations[r].front == instr || relations[r].back == instr) count++;
    return count;
  endfunction

  function automatic bit active(relation_t r);
    return open_of[r.spread] && open_of[r.front] && open_of[r.back];
  endfunction

  function automatic side_best_t scan_best(int instr, bit side);
    side_best_t best = '{valid: 1'b0, level: 0};
    for (int l = 0; l < LEVELS; l++) begin
      if (level_total[instr][side][l] > 0) begin
        if (side == SIDE_BUY || !best.valid) best = '{valid: 1'b1, level: l};
      end
    end
    return best;
  endfunction

  function automatic longint best_total(int instr, bit side);
    if (!model_best[instr][side].valid) return 0;
    return level_total[instr][side][model_best[instr][side].level];
  endfunction

  // Implied price of one relation for one target and side. Sources come in
  // the order of their fill events.
  function automatic void relation_price(relation_t r, int target, bit side, output bit ok,
                                         output int level, output longint quantity,
                                         output int instr[2], output bit source_side[2]);
    int l0, l1;
    if (target == r.spread) begin
      instr = '{r.front, r.back};
      source_side = '{side, !side};
    end else if (target == r.front) begin
      instr = '{r.spread, r.back};
      source_side = '{side, side};
    end else begin
      instr = '{r.front, r.spread};
      source_side = '{side, !side};
    end
    l0 = model_best[instr[0]][source_side[0]].level;
    l1 = model_best[instr[1]][source_side[1]].level;
    if (target == r.front) level = l0 + l1 - r.offset;
    else level = l0 - l1 + r.offset;
    ok = active(r) && model_best[instr[0]][source_side[0]].valid &&
        model_best[instr[1]][source_side[1]].valid && level >= 0 && level < LEVELS;
    quantity = best_total(instr[0], source_side[0]);
    if (best_total(instr[1], source_side[1]) < quantity)
      quantity = best_total(instr[1], source_side[1]);
  endfunction

  function automatic bit better(bit side, int a, int b);
    return (side == SIDE_BUY) ? (a > b) : (a < b);
  endfunction

  // Candidate for an aggressor on aggressor_side, the implied liquidity of
  // the other side
  function automatic candidate_t candidate(int target, bit aggressor_side);
    candidate_t best;
    bit side = !aggressor_side;
    best.valid = 1'b0;
    best.level = 0;
    foreach (relations[r]) begin
      bit ok;
      int level;
      longint quantity;
      int instr[2];
      bit source_side[2];
      if (!(relations[r].spread == target || relations[r].front == target ||
            relations[r].back == target))
        continue;
      relation_price(relations[r], target, side, ok, level, quantity, instr, source_side);
      if (!ok) continue;
      if (best.valid && level == best.level) tie_seen++;
      if (!best.valid || better(
              side, level, best.level
          ) || (level == best.level && global_of[relations[r].spread] < best.spread_global)) begin
        best.valid = 1'b1;
        best.level = level;
        best.spread_global = global_of[relations[r].spread];
        best.instr = instr;
        best.side = source_side;
        best.source_level = '{
            model_best[instr[0]][source_side[0]].level,
            model_best[instr[1]][source_side[1]].level
        };
      end
    end
    return best;
  endfunction

  function automatic top_t current_top(int target, bit side);
    top_t top = '{exists: 1'b0, level: 0, quantity: 0};
    foreach (relations[r]) begin
      bit ok;
      int level;
      longint quantity;
      int instr[2];
      bit source_side[2];
      if (!(relations[r].spread == target || relations[r].front == target ||
            relations[r].back == target))
        continue;
      relation_price(relations[r], target, side, ok, level, quantity, instr, source_side);
      if (!ok) continue;
      if (top.exists && level == top.level) begin
        top.quantity += quantity;
        sum_seen++;
      end else if (!top.exists || better(side, level, top.level)) begin
        top = '{exists: 1'b1, level: level, quantity: quantity};
      end
    end
    return top;
  endfunction

  // Side signature as the unit sees it: best price and best-level total
  typedef struct {
    bit     valid;
    int     level;
    longint total;
  } signature_t;

  signature_t before_sig   [INSTRUMENTS] [2];
  bit         before_active[          $];

  // Slots whose tops the next step forms again: every member of a relation
  // whose activity changed, and the other two members of a changed source
  bit         formed       [INSTRUMENTS];

  function automatic signature_t signature(int instr, bit side);
    signature_t sig;
    sig.valid = model_best[instr][side].valid;
    sig.level = sig.valid ? model_best[instr][side].level : 0;
    sig.total = best_total(instr, side);
    return sig;
  endfunction

  function automatic void snapshot();
    for (int i = 0; i < INSTRUMENTS; i++) begin
      for (int d = 0; d < 2; d++) before_sig[i][d] = signature(i, 1'(d));
    end
    before_active.delete();
    foreach (relations[r]) before_active.push_back(active(relations[r]));
  endfunction

  // A change of a source of an active relation, or of activity, is due for
  // the next tops step
  function automatic void note_changes();
    foreach (relations[r]) begin
      int member[3] = '{relations[r].spread, relations[r].front, relations[r].back};
      if (r < before_active.size() && before_active[r] != active(relations[r])) begin
        expect_dirty = 1'b1;
        fetch_due = 1'b1;
        foreach (member[m]) formed[member[m]] = 1'b1;
      end
      if (!active(relations[r])) continue;
      foreach (member[m]) begin
        for (int d = 0; d < 2; d++) begin
          if (signature(member[m], 1'(d)) != before_sig[member[m]][d]) begin
            expect_dirty = 1'b1;
            foreach (member[o]) if (o != m) formed[member[o]] = 1'b1;
          end
        end
      end
    end
  endfunction

  // ==========================================================================
  // Book port
  // ==========================================================================

  typedef struct {
    bit     best_write;
    int     best_instr;
    bit     best_side;
    bit     best_valid;
    int     best_level;
    bit     level_write;
    int     write_instr;
    bit     write_side;
    int     write_level;
    longint write_visible;
    bit     read;
    bit     read_occupied;
    bit     row_occupied;
    int     read_instr;
    bit     read_side;
    int     read_level;
  } cycle_t;

  bit     read_due = 1'b0;
  longint read_due_total;

  function automatic level_t garbage_level();
    level_t entry;
    entry = level_t'(LEVEL_ENTRY_W'({$urandom, $urandom, $urandom}));
    return entry;
  endfunction

  // Strobes low, every field the unit must not use without its strobe random
  task automatic idle_book();
    book.best_write       = 1'b0;
    book.best_write_instr = LOCAL_INSTR_W'($urandom_range(INSTRUMENTS - 1));
    book.best_write_side  = 1'($urandom);
    book.best_write_value = best_t'(BEST_W'($urandom));
    book.write            = 1'b0;
    book.write_instr      = LOCAL_INSTR_W'($urandom_range(INSTRUMENTS - 1));
    book.write_side       = 1'($urandom);
    book.write_level      = LEVEL_W'($urandom);
    book.write_entry      = garbage_level();
    book.read             = 1'b0;
    book.read_occupied    = 1'b0;
    book.row_occupied     = 1'($urandom);
    book.read_instr       = LOCAL_INSTR_W'($urandom_range(INSTRUMENTS - 1));
    book.read_side        = 1'($urandom);
    book.read_level       = LEVEL_W'($urandom);
    book.best_instr       = LOCAL_INSTR_W'($urandom_range(INSTRUMENTS - 1));
    book.best_buy         = best_t'(BEST_W'($urandom));
    book.best_sell        = best_t'(BEST_W'($urandom));
  endtask

  function automatic cycle_t no_cycle();
    cycle_t c;
    c.best_write = 1'b0;
    c.level_write = 1'b0;
    c.read = 1'b0;
    c.read_occupied = 1'b0;
    return c;
  endfunction

  // Read data follows its read by one cycle and is random otherwise
  task automatic finish_cycle(bit read_made, longint total);
    tick();
    port.quick_arm = 1'b0;
    idle_book();
    book.read_entry = garbage_level();
    read_due = read_made;
    read_due_total = total;
    if (read_due) book.read_entry.visible = TOTAL_W'(read_due_total);
  endtask

  // A quick step is armed with the next book write
  bit arm_write = 1'b0;

  task automatic drive(cycle_t c);
    bit made;
    idle_book();
    if (arm_write && (c.best_write || c.level_write)) begin
      port.quick_arm = 1'b1;
      arm_write      = 1'b0;
    end
    if (c.best_write) begin
      book.best_write       = 1'b1;
      book.best_write_instr = LOCAL_INSTR_W'(c.best_instr);
      book.best_write_side  = c.best_side;
      book.best_write_value = '{valid: c.best_valid, level: LEVEL_W'(c.best_level)};
    end
    if (c.level_write) begin
      book.write               = 1'b1;
      book.write_instr         = LOCAL_INSTR_W'(c.write_instr);
      book.write_side          = c.write_side;
      book.write_level         = LEVEL_W'(c.write_level);
      book.write_entry.visible = TOTAL_W'(c.write_visible);
    end
    made = 1'b0;
    if (c.read || c.read_occupied) begin
      book.read          = c.read;
      book.read_occupied = c.read_occupied;
      book.row_occupied  = c.row_occupied;
      book.read_instr    = LOCAL_INSTR_W'(c.read_instr);
      book.read_side     = c.read_side;
      book.read_level    = LEVEL_W'(c.read_level);
      made               = c.read || (c.read_occupied && c.row_occupied);
    end
    if (c.best_write || c.level_write) last_write_at = cycle_now;
    if (made) last_read_at = cycle_now;
    finish_cycle(made, made ? level_total[c.read_instr][c.read_side][c.read_level] : 0);
  endtask

  task automatic idle_cycles(int count);
    repeat (count) drive(no_cycle());
  endtask

  function automatic cycle_t best_cycle(cycle_t c, int instr, bit side);
    c.best_write = 1'b1;
    c.best_instr = instr;
    c.best_side  = side;
    c.best_valid = model_best[instr][side].valid;
    c.best_level = model_best[instr][side].level;
    return c;
  endfunction

  function automatic cycle_t level_cycle(cycle_t c, int instr, bit side, int level);
    c.level_write   = 1'b1;
    c.write_instr   = instr;
    c.write_side    = side;
    c.write_level   = level;
    c.write_visible = level_total[instr][side][level];
    return c;
  endfunction

  // ==========================================================================
  // Book operations
  // ==========================================================================

  // Order of the level and best writes: together, level first, best first
  task automatic book_change(int instr, bit side, int level, longint delta, int order,
                             bit read_after);
    side_best_t old_best = model_best[instr][side];
    bit         moved;
    snapshot();
    level_total[instr][side][level] += delta;
    if (level_total[instr][side][level] < 0) level_total[instr][side][level] = 0;
    model_best[instr][side] = scan_best(instr, side);
    moved = model_best[instr][side] != old_best;
    if (trace)
      $display(
          "%0t change %0d/%0d level %0d by %0d order %0d moved %b",
          $time,
          instr,
          side,
          level,
          delta,
          order,
          moved
      );
    case (order)
      0:
      drive(level_cycle(moved ? best_cycle(no_cycle(), instr, side) : no_cycle(), instr, side, level
            ));
      1: begin
        drive(level_cycle(no_cycle(), instr, side, level));
        if (moved) drive(best_cycle(no_cycle(), instr, side));
      end
      default: begin
        if (moved) drive(best_cycle(no_cycle(), instr, side));
        drive(level_cycle(no_cycle(), instr, side, level));
      end
    endcase
    if (read_after && model_best[instr][side].valid) begin
      cycle_t c = no_cycle();
      c.read       = 1'b1;
      c.read_instr = instr;
      c.read_side  = side;
      c.read_level = model_best[instr][side].level;
      drive(c);
    end
    ops_count++;
    note_changes();
  endtask

  // A best that moves to a level whose total the unit has never seen. The
  // total of the current best never changes without a level write.
  task automatic best_only(int instr, bit side, int level, longint total);
    if (model_best[instr][side].valid && model_best[instr][side].level == level) return;
    snapshot();
    if (side == SIDE_BUY) begin
      for (int l = level + 1; l < LEVELS; l++) level_total[instr][side][l] = 0;
    end else begin
      for (int l = 0; l < level; l++) level_total[instr][side][l] = 0;
    end
    level_total[instr][side][level] = total;
    model_best[instr][side] = scan_best(instr, side);
    if (trace) $display("%0t best only %0d/%0d level %0d", $time, instr, side, level);
    drive(best_cycle(no_cycle(), instr, side));
    ops_count++;
    note_changes();
  endtask

  task automatic book_read(int instr, bit side, int level, bit occupied_form);
    cycle_t c = no_cycle();
    snapshot();
    c.read          = !occupied_form;
    c.read_occupied = occupied_form;
    c.row_occupied  = level_total[instr][side][level] > 0;
    c.read_instr    = instr;
    c.read_side     = side;
    c.read_level    = level;
    drive(c);
    ops_count++;
    note_changes();
  endtask

  // Writes that change nothing the unit keeps
  task automatic book_same(int instr, bit side);
    cycle_t c = no_cycle();
    snapshot();
    c = best_cycle(c, instr, side);
    if (model_best[instr][side].valid)
      c = level_cycle(c, instr, side, model_best[instr][side].level);
    drive(c);
    ops_count++;
    note_changes();
  endtask

  // ==========================================================================
  // Relations and phases
  // ==========================================================================

  task automatic write_relation(bit add, int spread, int front, int back);
    relation_t r;
    int offset = saturate_offset(base_of[front] - base_of[back] - base_of[spread]);
    snapshot();
    cfg_rel              = '0;
    cfg_rel.add          = add;
    cfg_rel.spread_local = LOCAL_INSTR_W'(spread);
    cfg_rel.front_local  = LOCAL_INSTR_W'(front);
    cfg_rel.back_local   = LOCAL_INSTR_W'(back);
    cfg_rel.spread       = INSTR_W'(global_of[spread]);
    cfg_rel.front        = INSTR_W'(global_of[front]);
    cfg_rel.back         = INSTR_W'(global_of[back]);
    cfg_rel.spread_base  = PRICE_W'(base_of[spread]);
    cfg_rel.front_base   = PRICE_W'(base_of[front]);
    cfg_rel.back_base    = PRICE_W'(base_of[back]);
    cfg_rel.offset       = REL_OFFSET_W'(offset);
    cfg_relation         = 1'b1;
    last_write_at        = cycle_now;
    if (trace)
      $display("%0t relation %b %0d %0d %0d offset %0d", $time, add, spread, front, back, offset);
    if (add) begin
      int member[3] = '{spread, front, back};
      foreach (member[m]) begin
        if (!holds_slot(member[m])) begin
          open_of[member[m]] = 1'b0;
          for (int d = 0; d < 2; d++)
          last_top[member[m]][d] = '{exists: 1'b0, level: 0, quantity: 0};
        end
      end
      r = '{spread: spread, front: front, back: back, offset: offset};
      relations.push_back(r);
    end else begin
      foreach (relations[i]) begin
        if (relations[i].spread == spread) begin
          relations.delete(i);
          break;
        end
      end
    end
    drive(no_cycle());
    cfg_relation = 1'b0;
    cfg_rel = relation_cfg_t'(RELATION_CFG_W'({
      $urandom, $urandom, $urandom, $urandom, $urandom, $urandom
    }));
    idle_cycles(CFG_SPACING - 1);
    config_count++;
    check_related();
  endtask

  task automatic set_phase(int instr, bit open);
    cycle_t c = no_cycle();
    snapshot();
    port.phase_write = 1'b1;
    port.phase_instr = LOCAL_INSTR_W'(instr);
    port.phase_open  = open;
    if (holds_slot(instr)) open_of[instr] = open;
    if (trace) $display("%0t phase %0d %b", $time, instr, open);
    last_write_at = cycle_now;
    drive(c);
    port.phase_write = 1'b0;
    port.phase_instr = LOCAL_INSTR_W'($urandom);
    port.phase_open  = 1'($urandom);
    note_changes();
  endtask

  task automatic check_related();
    for (int i = 0; i < INSTRUMENTS; i++) begin
      if (port.related[i] !== holds_slot(i)) begin
        fail($sformatf("related[%0d] is %b, expected %b", i, port.related[i], holds_slot(i)));
      end
    end
    for (int i = INSTRUMENTS; i < MAX_LANE_INSTR; i++) begin
      if (port.related[i] !== 1'b0) fail($sformatf("related[%0d] set beyond the lane", i));
    end
  endtask

  // ==========================================================================
  // Candidate probes
  // ==========================================================================

  // Called two cycles after the last book change
  // The sweep candidate follows cand_instr one clock later and cand_side at
  // once, so each instrument is shown for a cycle before its sides are read
  task automatic check_candidates();
    for (int i = 0; i < INSTRUMENTS; i++) begin
      port.cand_instr = LOCAL_INSTR_W'(i);
      tick();
      for (int a = 0; a < 2; a++) begin
        candidate_t expected = candidate(i, 1'(a));
        port.look_instr = LOCAL_INSTR_W'(i);
        port.look_side  = 1'(a);
        port.cand_side  = 1'(a);
        #1;
        probe_count++;
        if (port.look_valid !== expected.valid ||
            (expected.valid && port.look_level !== LEVEL_W'(expected.level))) begin
          fail($sformatf(
               "look instr %0d side %0d: valid %b level %0d, expected %b %0d",
               i,
               a,
               port.look_valid,
               port.look_level,
               expected.valid,
               expected.level
               ));
        end
        if (port.cand_valid !== expected.valid ||
            (expected.valid && port.cand_level !== LEVEL_W'(expected.level))) begin
          fail($sformatf(
               "cand instr %0d side %0d: valid %b level %0d, expected %b %0d",
               i,
               a,
               port.cand_valid,
               port.cand_level,
               expected.valid,
               expected.level
               ));
        end
        if (expected.valid) begin
          cand_seen++;
          for (int k = 0; k < 2; k++) begin
            implied_source_t want;
            want.instr      = LOCAL_INSTR_W'(expected.instr[k]);
            want.side       = expected.side[k];
            want.level      = LEVEL_W'(expected.source_level[k]);
            want.instrument = INSTR_W'(global_of[expected.instr[k]]);
            want.base       = PRICE_W'(base_of[expected.instr[k]]);
            if (port.cand_source[k] !== want) begin
              fail($sformatf(
                   "cand instr %0d side %0d source %0d: %0d/%0d level %0d, expected %0d/%0d %0d",
                   i,
                   a,
                   k,
                   port.cand_source[k].instr,
                   port.cand_source[k].side,
                   port.cand_source[k].level,
                   want.instr,
                   want.side,
                   want.level
                   ));
            end
          end
        end
      end
    end
  endtask

  // Dirty and candidates after a change, at the candidate latency
  task automatic settle_and_check();
    idle_cycles(CAND_LATENCY - 1);
    if (port.dirty !== expect_dirty) begin
      fail($sformatf("dirty %b, expected %b", port.dirty, expect_dirty));
    end
    if (!fetch_due) check_candidates();
  endtask

  // ==========================================================================
  // Tops step
  // ==========================================================================

  implied_top_t expected_tops[$];
  event_t       seen_events  [$];

  function automatic void expected_step();
    int order[$];
    expected_tops.delete();
    for (int i = 0; i < INSTRUMENTS; i++) if (holds_slot(i)) order.push_back(i);
    order.sort() with (global_of[item]);
    foreach (order[n]) begin
      for (int d = 0; d < 2; d++) begin
        top_t now = current_top(order[n], 1'(d));
        if (now != last_top[order[n]][d]) begin
          implied_top_t t;
          t.quantity   = TOTAL_W'(now.quantity);
          t.level      = LEVEL_W'(now.level);
          t.exists     = now.exists;
          t.side       = 1'(d);
          t.instrument = INSTR_W'(global_of[order[n]]);
          expected_tops.push_back(t);
          last_top[order[n]][d] = now;
        end
      end
    end
  endfunction

  function automatic string top_text(implied_top_t t);
    return $sformatf(
        "%0d/%0d %s level %0d qty %0d",
        t.instrument,
        t.side,
        t.exists ? "at" : "none",
        t.level,
        t.quantity
    );
  endfunction

  function automatic string pair_text(implied_pair_t p);
    return p.two ? {top_text(p.first), " and ", top_text(p.second)} : top_text(p.first);
  endfunction

  // A step without a fetch may run without tops_owns, as beside the next
  // command. In the random stream such a step may then see one level write,
  // once tops_hold is low, which must leave its tops as the book was at its
  // start and mark the change for the next step.
  bit disturb_enable = 1'b0;
  int disturbed_steps = 0;

  // Go patterns: 0 draws go every cycle, 1 holds it low for stretches of up
  // to go_low_longest cycles between runs of random go
  int go_mode = 0;
  int go_low_longest = 60;
  int go_run = 0;
  bit go_level = 1'b1;

  function automatic bit next_go(int go_percent);
    if (go_mode == 0) return $urandom_range(99) < go_percent;
    if (go_run == 0) begin
      go_level = !go_level;
      go_run   = go_level ? $urandom_range(12, 1) : $urandom_range(go_low_longest, 1);
    end
    go_run--;
    return go_level && $urandom_range(99) < go_percent;
  endfunction

  // Slots formed by the step that starts now, from the model's marks
  function automatic int take_formed();
    int count = 0;
    for (int i = 0; i < INSTRUMENTS; i++) begin
      if (formed[i] && holds_slot(i)) count++;
      formed[i] = 1'b0;
    end
    return count;
  endfunction

  function automatic bit disturb_pick(output int instr, output bit side);
    int picks[$];
    int pick;
    for (int i = 0; i < INSTRUMENTS; i++) begin
      for (int d = 0; d < 2; d++) begin
        if (holds_slot(i) && model_best[i][d].valid) picks.push_back(2 * i + d);
      end
    end
    if (picks.size() == 0) return 1'b0;
    pick  = picks[$urandom_range(picks.size()-1)];
    instr = pick / 2;
    side  = 1'(pick % 2);
    return 1'b1;
  endfunction

  task automatic run_tops(int go_percent, bit quick = 1'b0);
    int     cycles = 0;
    bit     done = 1'b0;
    int     index = 0;
    bit     beside;
    bit     disturbed = 1'b0;
    bit     fetched = fetch_due;
    bit     past_queue = 1'b0;
    int     emitted = 0;
    cycle_t c;
    while (!quick && (cycle_now - last_write_at < START_AFTER_WRITE ||
                      cycle_now - last_read_at < START_AFTER_READ)) begin
      drive(no_cycle());
    end
    expected_step();
    last_step_slots = take_formed();
    if (trace) $display("%0t tops step, dirty %b expected %b", $time, port.dirty, expect_dirty);
    if (trace)
      foreach (expected_tops[t])
        $display(
            "%0t   expect %0d/%0d %b %0d %0d",
            $time,
            expected_tops[t].instrument,
            expected_tops[t].side,
            expected_tops[t].exists,
            expected_tops[t].level,
            expected_tops[t].quantity
        );
    seen_events.delete();
    beside          = quick || (!port.tops_fetch && $urandom_range(1));
    port.tops_owns  = !beside;
    port.tops_start = !quick;
    in_step = 1'b1;
    while (!done) begin
      idle_book();
      port.go = next_go(go_percent);
      book.best_instr = port.fetch_instr;
      book.best_buy = '{
          valid: model_best[port.fetch_instr][SIDE_BUY].valid,
          level: LEVEL_W'(model_best[port.fetch_instr][SIDE_BUY].level)
      };
      book.best_sell = '{
          valid: model_best[port.fetch_instr][SIDE_SELL].valid,
          level: LEVEL_W'(model_best[port.fetch_instr][SIDE_SELL].level)
      };
      #1;
      if (port.fetch_read) begin
        book.read       = 1'b1;
        book.read_instr = port.fetch_instr;
        book.read_side  = port.fetch_side;
        book.read_level = port.fetch_level;
        fetch_reads++;
        fetch_total++;
        fetched = 1'b1;
      end

      // Backlog: tops of the step not yet sent
      if (!port.go && expected_tops.size() > emitted) begin
        go_low_owed++;
        if (expected_tops.size() - emitted > deepest_backlog) begin
          deepest_backlog = expected_tops.size() - emitted;
        end
      end
      if (!fetched && cycles >= QUEUE_PROOF_CYCLES &&
          expected_tops.size() - emitted > QUEUE_PROOF_TOPS) begin
        past_queue = 1'b1;
      end

      if (port.tops_emit) begin
        if (!port.go) fail("implied top emitted without go");
        seen_events.push_back(port.tops_evt);
        emitted += event_implied_pair(port.tops_evt).two ? 2 : 1;
      end
      if (port.tops_done && !port.go) fail("tops done without go");
      if (beside && port.fetch_read) fail("fetch by a step without the book ports");
      if (!beside && cycles > 0 && (port.tops_hold || port.tops_hold_next)) begin
        fail("owned step holds the book");
      end
      done = port.tops_done;
      if (disturb_enable && beside && !disturbed && !done && !port.tops_hold &&
          !port.fetch_read && $urandom_range(
              1
          )) begin
        int instr;
        bit side;
        if (disturb_pick(instr, side)) begin
          int level = model_best[instr][side].level;
          snapshot();
          level_total[instr][side][level] += $urandom_range(5, 1);
          book.write               = 1'b1;
          book.write_instr         = LOCAL_INSTR_W'(instr);
          book.write_side          = side;
          book.write_level         = LEVEL_W'(level);
          book.write_entry.visible = TOTAL_W'(level_total[instr][side][level]);
          last_write_at            = cycle_now;
          disturbed                = 1'b1;
          disturbed_steps++;
        end
      end
      if (done && port.fetch_read) fail("tops done in a cycle with a fetch");
      finish_cycle(
          port.fetch_read,
          port.fetch_read ? level_total[port.fetch_instr][port.fetch_side][port.fetch_level] : 0);
      port.tops_start = 1'b0;
      cycles++;
      if (cycles > TOPS_WATCHDOG) begin
        fail("tops step never ended");
        done = 1'b1;
      end
    end
    in_step = 1'b0;
    port.tops_owns = 1'b0;
    port.go = 1'b1;
    tops_steps++;
    last_step_cycles = cycles;
    if (cycles > longest_step) longest_step = cycles;
    if (last_step_slots > widest_step) widest_step = last_step_slots;
    slot_steps[last_step_slots]++;
    if (expected_tops.size() % 2 == 1) odd_steps++;
    if (past_queue) queue_full_steps++;

    // Two tops an event, the last event of the step may hold one
    while (index < expected_tops.size()) begin
      implied_pair_t pair;
      event_t        want;
      pair = '0;
      pair.first = expected_tops[index];
      if (index + 1 < expected_tops.size()) begin
        pair.two    = 1'b1;
        pair.second = expected_tops[index+1];
      end
      want = implied_top_event(pair, 1'b0);
      if (index / 2 >= seen_events.size()) begin
        fail($sformatf(
             "missing implied top event %0d of %0d, first instrument %0d side %0d",
             index / 2,
             (expected_tops.size() + 1) / 2,
             pair.first.instrument,
             pair.first.side
             ));
      end else if (seen_events[index/2] !== want) begin
        implied_pair_t got = event_implied_pair(seen_events[index/2]);
        fail($sformatf(
             "implied top event %0d is %s, expected %s", index / 2, pair_text(got), pair_text(pair)
             ));
      end
      index += 2;
    end
    if (seen_events.size() > (expected_tops.size() + 1) / 2) begin
      fail(
          $sformatf(
          "%0d implied top events, expected %0d", seen_events.size(), (expected_tops.size() + 1) / 2
          ));
    end
    tops_seen += expected_tops.size();
    expect_dirty = 1'b0;
    fetch_due = 1'b0;
    if (disturbed) begin
      note_changes();
      idle_cycles(CAND_LATENCY);
    end

    c = no_cycle();
    drive(c);
    if (port.dirty !== expect_dirty) fail("dirty after the tops step");
    if (!expect_dirty && (quiet !== 1'b1)) fail("not quiet after the tops step");
  endtask

  // Hand-computed tops of the last step, as instrument, side, exists, level, quantity
  task automatic expect_tops(int list[$], string name);
    int count = 0;
    foreach (seen_events[e]) begin
      implied_pair_t pair = event_implied_pair(seen_events[e]);
      for (int k = 0; k < (pair.two ? 2 : 1); k++) begin
        implied_top_t t = (k == 0) ? pair.first : pair.second;
        int at = 5 * count;
        if (at >= list.size()) begin
          fail($sformatf("%s: extra top %0d/%0d", name, t.instrument, t.side));
        end else if (t.instrument != INSTR_W'(list[at]) || t.side != 1'(list[at+1]) ||
                     t.exists != 1'(list[at+2]) || t.level != LEVEL_W'(list[at+3]) ||
                     t.quantity != TOTAL_W'(list[at+4])) begin
          fail($sformatf(
               "%s: top %0d is %0d/%0d %b %0d %0d, expected %0d/%0d %0d %0d %0d",
               name,
               count,
               t.instrument,
               t.side,
               t.exists,
               t.level,
               t.quantity,
               list[at],
               list[at+1],
               list[at+2],
               list[at+3],
               list[at+4]
               ));
        end
        count++;
      end
    end
    if (5 * count != list.size()) begin
      fail($sformatf("%s: %0d tops, expected %0d", name, count, list.size() / 5));
    end
  endtask

  task automatic expect_candidate(int instr, bit aggressor_side, bit valid, int level, string name);
    port.look_instr = LOCAL_INSTR_W'(instr);
    port.look_side  = aggressor_side;
    port.cand_instr = LOCAL_INSTR_W'(instr);
    port.cand_side  = aggressor_side;
    tick();
    #1;
    if (port.look_valid !== valid || (valid && port.look_level !== LEVEL_W'(level))) begin
      fail($sformatf(
           "%s: look %0d side %0d is %b %0d, expected %b %0d",
           name,
           instr,
           aggressor_side,
           port.look_valid,
           port.look_level,
           valid,
           level
           ));
    end
  endtask

  task automatic expect_source(int index, int instr, bit side, int level, string name);
    if (port.cand_source[index].instr !== LOCAL_INSTR_W'(instr) ||
        port.cand_source[index].side !== side ||
        port.cand_source[index].level !== LEVEL_W'(level)) begin
      fail($sformatf(
           "%s: source %0d is %0d/%0d level %0d, expected %0d/%0d %0d",
           name,
           index,
           port.cand_source[index].instr,
           port.cand_source[index].side,
           port.cand_source[index].level,
           instr,
           side,
           level
           ));
    end
  endtask

  // ==========================================================================
  // Set-up
  // ==========================================================================

  task automatic reset_unit();
    rst_n = 1'b0;
    cfg_relation = 1'b0;
    cfg_rel = '0;
    port.phase_write = 1'b0;
    port.phase_instr = '0;
    port.phase_open = 1'b0;
    port.look_instr = '0;
    port.look_side = 1'b0;
    port.cand_instr = '0;
    port.cand_side = 1'b0;
    port.go = 1'b1;
    port.tops_start = 1'b0;
    port.tops_owns = 1'b0;
    port.tops_owed = 1'b0;
    port.quick_arm = 1'b0;
    port.quick_instr = '0;
    idle_book();
    book.read_entry = garbage_level();
    relations.delete();
    for (int i = 0; i < INSTRUMENTS; i++) begin
      open_of[i] = 1'b0;
      formed[i]  = 1'b0;
      for (int d = 0; d < 2; d++) begin
        for (int l = 0; l < LEVELS; l++) level_total[i][d][l] = 0;
        model_best[i][d] = '{valid: 1'b0, level: 0};
        last_top[i][d]   = '{exists: 1'b0, level: 0, quantity: 0};
      end
    end
    expect_dirty = 1'b0;
    fetch_due = 1'b0;
    read_due = 1'b0;
    repeat (4) tick();
    rst_n = 1'b1;
    idle_cycles(2);
    if (port.dirty !== 1'b0 || quiet !== 1'b1 || port.related !== '0) fail("state after reset");
  endtask

  // Global numbers do not follow local indices, so the publication order is
  // not the slot order
  task automatic number_instruments();
    for (int i = 0; i < INSTRUMENTS; i++) begin
      global_of[i] = (i * 37 + 11) % NUM_INSTRUMENTS;
      base_of[i]   = 1000 + 7 * i;
    end
  endtask

  // Level contents without any port traffic, as if written before any slot
  // existed
  task automatic preload(int instr, bit side, int level, longint total);
    level_total[instr][side][level] = total;
    model_best[instr][side] = scan_best(instr, side);
  endtask

  task automatic open_all(bit open);
    for (int i = 0; i < INSTRUMENTS; i++) begin
      if (holds_slot(i) && open_of[i] != open) set_phase(i, open);
    end
  endtask

  // ==========================================================================
  // Directed cases
  // ==========================================================================

  // Relation S = F - K with S local 10 (global 300, base 0), F local 3
  // (global 100, base 1000) and K local 7 (global 200, base 990), so C = 10
  task automatic directed_basic();
    int list[$];
    reset_unit();
    number_instruments();
    global_of[10] = 300;
    base_of[10] = 0;
    global_of[3] = 100;
    base_of[3] = 1000;
    global_of[7] = 200;
    base_of[7] = 990;
    preload(3, SIDE_BUY, 120, 5);
    preload(3, SIDE_SELL, 125, 7);
    preload(7, SIDE_BUY, 100, 3);
    preload(7, SIDE_SELL, 104, 9);
    preload(10, SIDE_BUY, 14, 2);
    preload(10, SIDE_SELL, 20, 4);
    write_relation(1'b1, 10, 3, 7);
    if (relations[0].offset != 10) fail("offset of the basic relation");

    // Not active until all three are open
    set_phase(10, 1'b1);
    set_phase(3, 1'b1);
    settle_and_check();
    if (port.dirty !== 1'b0) fail("dirty before activation");
    set_phase(7, 1'b1);
    if (!fetch_due) fail("activation not seen by the model");
    settle_and_check();
    fetch_reads = 0;
    run_tops(100);
    if (fetch_reads != 6) fail($sformatf("activation fetched %0d totals, expected 6", fetch_reads));
    list = '{
        100,
        0,
        1,
        104,
        2,
        100,
        1,
        1,
        114,
        4,
        200,
        0,
        1,
        110,
        4,
        200,
        1,
        1,
        121,
        2,
        300,
        0,
        1,
        26,
        5,
        300,
        1,
        1,
        35,
        3
    };
    expect_tops(list, "activation");
    if (seen_events.size() != 3) fail("activation packs six tops into three events");
    settle_and_check();

    // Candidates: a buy of S takes the implied S ask, a sell of F the bid
    expect_candidate(10, SIDE_BUY, 1'b1, 35, "S ask");
    expect_source(0, 3, SIDE_SELL, 125, "S ask");
    expect_source(1, 7, SIDE_BUY, 100, "S ask");
    expect_candidate(3, SIDE_SELL, 1'b1, 104, "F bid");
    expect_source(0, 10, SIDE_BUY, 14, "F bid");
    expect_source(1, 7, SIDE_BUY, 100, "F bid");
    expect_candidate(7, SIDE_BUY, 1'b1, 121, "K ask");
    expect_source(0, 3, SIDE_SELL, 125, "K ask");
    expect_source(1, 10, SIDE_BUY, 14, "K ask");
    expect_candidate(20, SIDE_BUY, 1'b0, 0, "no relation");

    // An add joining F's best bid raises the S bid quantity, the K bid stays
    // limited by the S ask
    book_change(3, SIDE_BUY, 120, 4, 0, 1'b0);
    settle_and_check();
    run_tops(60);
    list = '{300, 0, 1, 26, 9};
    expect_tops(list, "join F bid");

    // A better K bid moves F bid, S ask and K's own sides stay
    book_change(7, SIDE_BUY, 102, 1, 2, 1'b0);
    settle_and_check();
    run_tops(100);
    list = '{100, 0, 1, 106, 1, 300, 1, 1, 33, 1};
    expect_tops(list, "better K bid");

    // Cancel empties K's best bid, the old level 100 holds 3 and is only
    // fetched by the tops step
    book_change(7, SIDE_BUY, 102, -1, 1, 1'b0);
    settle_and_check();
    fetch_reads = 0;
    run_tops(100);
    if (fetch_reads != 1) fail($sformatf("%0d totals fetched, expected 1", fetch_reads));
    list = '{100, 0, 1, 104, 2, 300, 1, 1, 35, 3};
    expect_tops(list, "K bid back to 100");

    // Same values written again change nothing
    book_same(3, SIDE_BUY);
    book_same(7, SIDE_SELL);
    settle_and_check();
    if (port.dirty !== 1'b0) fail("dirty after writes of unchanged values");

    // A read of a best level that is already known changes nothing
    book_read(3, SIDE_SELL, 125, 1'b0);
    book_read(7, SIDE_SELL, 104, 1'b1);
    settle_and_check();

    // Deactivation sends every top to none
    set_phase(3, 1'b0);
    settle_and_check();
    run_tops(100);
    list = '{
        100,
        0,
        0,
        0,
        0,
        100,
        1,
        0,
        0,
        0,
        200,
        0,
        0,
        0,
        0,
        200,
        1,
        0,
        0,
        0,
        300,
        0,
        0,
        0,
        0,
        300,
        1,
        0,
        0,
        0
    };
    expect_tops(list, "deactivation");
    expect_candidate(10, SIDE_BUY, 1'b0, 0, "inactive");

    // Every source side is fetched again at the next activation, although
    // none changed
    set_phase(3, 1'b1);
    fetch_reads = 0;
    run_tops(100);
    if (fetch_reads != 6)
      fail($sformatf("reactivation fetched %0d totals, expected 6", fetch_reads));
    settle_and_check();
  endtask

  // Negative offsets and the band edges
  task automatic directed_edges();
    int list[$];
    reset_unit();
    number_instruments();

    // S = 12 - 13 with C = 1000 - 1010 - 5 = -15
    base_of[12] = 1000;
    base_of[13] = 1010;
    base_of[14] = 5;
    preload(12, SIDE_BUY, 40, 10);
    preload(12, SIDE_SELL, 50, 10);
    preload(13, SIDE_BUY, 25, 10);
    preload(13, SIDE_SELL, 25, 10);
    preload(14, SIDE_BUY, 0, 10);
    preload(14, SIDE_SELL, 255, 10);
    write_relation(1'b1, 14, 12, 13);
    if (relations[0].offset != -15) fail("negative offset");
    open_all(1'b1);
    run_tops(100);
    settle_and_check();

    // S bid 40 - 25 - 15 = 0 is in the band, one level lower is not
    expect_candidate(14, SIDE_SELL, 1'b1, 0, "S bid at 0");
    book_change(12, SIDE_BUY, 39, 3, 0, 1'b0);
    book_change(12, SIDE_BUY, 40, -10, 0, 1'b0);
    settle_and_check();
    expect_candidate(14, SIDE_SELL, 1'b0, 0, "S bid at -1");
    run_tops(100);

    // F ask 255 + 25 + 15 lies outside, an S ask of 215 gives 255
    book_change(14, SIDE_SELL, 215, 2, 0, 1'b0);
    settle_and_check();
    expect_candidate(12, SIDE_BUY, 1'b1, 255, "F ask at 255");
    book_change(14, SIDE_SELL, 216, 2, 0, 1'b0);
    book_change(14, SIDE_SELL, 215, -2, 0, 1'b0);
    settle_and_check();
    expect_candidate(12, SIDE_BUY, 1'b0, 0, "F ask at 256");
    run_tops(100);

    // K ask 15 - 0 - 15 = 0 is in the band, 14 - 0 - 15 is not
    book_change(12, SIDE_SELL, 15, 1, 0, 1'b0);
    settle_and_check();
    expect_candidate(13, SIDE_BUY, 1'b1, 0, "K ask at 0");
    book_change(12, SIDE_SELL, 14, 1, 0, 1'b0);
    book_change(12, SIDE_SELL, 15, -1, 0, 1'b0);
    settle_and_check();
    expect_candidate(13, SIDE_BUY, 1'b0, 0, "K ask at -1");
    run_tops(100);
    settle_and_check();

    // Saturated offsets never give a price
    close_and_remove_all();
    base_of[20] = 100_000;
    base_of[21] = 0;
    base_of[22] = 0;
    preload(20, SIDE_BUY, 0, 1);
    preload(20, SIDE_SELL, 0, 1);
    preload(21, SIDE_BUY, 255, 1);
    preload(21, SIDE_SELL, 255, 1);
    preload(22, SIDE_BUY, 255, 1);
    preload(22, SIDE_SELL, 0, 1);
    write_relation(1'b1, 22, 20, 21);
    if (relations[0].offset != 2047) fail("offset saturation");
    open_all(1'b1);
    run_tops(100);
    list.delete();
    expect_tops(list, "saturated offset");
    settle_and_check();
  endtask

  task automatic close_and_remove_all();
    open_all(1'b0);
    if (expect_dirty) run_tops(100);
    while (relations.size() > 0) begin
      write_relation(1'b0, relations[0].spread, relations[0].front, relations[0].back);
    end
    for (int i = 0; i < INSTRUMENTS; i++) begin
      for (int d = 0; d < 2; d++) begin
        for (int l = 0; l < LEVELS; l++) level_total[i][d][l] = 0;
        model_best[i][d] = '{valid: 1'b0, level: 0};
      end
    end
  endtask

  // Outright 30 is the back of spread 31 (32 - 30) and the front of spread 33
  // (30 - 34), both with C = 0
  task automatic directed_two_relations();
    int list[$];
    reset_unit();
    number_instruments();
    global_of[30] = 500;
    global_of[31] = 700;
    global_of[32] = 400;
    global_of[33] = 600;
    global_of[34] = 450;
    base_of[30]   = 1000;
    base_of[32]   = 1000;
    base_of[34]   = 1000;
    base_of[31]   = 0;
    base_of[33]   = 0;

    // Spread 33 is added second but has the lower number, so it wins ties
    write_relation(1'b1, 31, 32, 30);
    write_relation(1'b1, 33, 30, 34);
    preload(32, SIDE_BUY, 100, 4);
    preload(32, SIDE_SELL, 110, 4);
    preload(31, SIDE_BUY, 5, 6);
    preload(31, SIDE_SELL, 8, 6);
    preload(33, SIDE_BUY, 2, 7);
    preload(33, SIDE_SELL, 4, 7);
    preload(34, SIDE_BUY, 93, 8);
    preload(34, SIDE_SELL, 98, 8);
    open_all(1'b1);
    run_tops(100);
    settle_and_check();

    // Bid of 30: 100 - 8 = 92 from spread 31, 2 + 93 = 95 from spread 33
    expect_candidate(30, SIDE_SELL, 1'b1, 95, "better of two");
    expect_source(0, 33, SIDE_BUY, 2, "better of two");
    expect_source(1, 34, SIDE_BUY, 93, "better of two");

    // Equal bids of 95: the quantities add up in the top, spread 33 leads
    book_change(31, SIDE_SELL, 5, 1, 0, 1'b0);
    settle_and_check();
    run_tops(100);
    expect_candidate(30, SIDE_SELL, 1'b1, 95, "tie");
    expect_source(0, 33, SIDE_BUY, 2, "tie");
    if (last_top[30][SIDE_BUY].quantity != 8) fail("tie quantity in the model");
    settle_and_check();

    // Asks of 30: 110 - 5 = 105 and 4 + 98 = 102, then 9 + 98 = 107
    expect_candidate(30, SIDE_BUY, 1'b1, 102, "ask of two");
    book_change(33, SIDE_SELL, 9, 2, 0, 1'b0);
    book_change(33, SIDE_SELL, 4, -7, 0, 1'b0);
    settle_and_check();
    expect_candidate(30, SIDE_BUY, 1'b1, 105, "ask after change");
    expect_source(0, 32, SIDE_SELL, 110, "ask after change");
    expect_source(1, 31, SIDE_BUY, 5, "ask after change");
    run_tops(100);
    settle_and_check();

    // A change of the bid of 30, a leg of two spreads, touches five slots
    // and four tops
    book_change(30, SIDE_BUY, 100, 1, 0, 1'b0);
    idle_cycles(2);
    run_tops(100);
    if (expected_tops.size() != 4) fail("four tops expected from a leg of two spreads");
    $display("implied directed: tops step after a best change of a leg of two spreads, %0d cycles",
             last_step_cycles);
    settle_and_check();

    // Only spread 31 loses activity, 30 keeps the other relation
    set_phase(31, 1'b0);
    run_tops(100);
    settle_and_check();
    expect_candidate(30, SIDE_BUY, 1'b1, 107, "one relation left");
  endtask

  // Removal, reuse of slots and the full slot count
  task automatic directed_slots();
    int spread;
    reset_unit();
    number_instruments();
    for (int i = 0; i < INSTRUMENTS; i++) begin
      base_of[i] = 1000 + 3 * i;
      for (int d = 0; d < 2; d++) begin
        if (i % 3 == 0) preload(i, 1'(d), d ? 15 + i % 4 : 5 + i % 4, 1 + i);
        else preload(i, 1'(d), d ? 140 + i % 5 : 120 + i % 7, 1 + i);
      end
    end

    // 21 relations on locals 0 to 62, spreads on multiples of 3 with offsets
    // of -2 to 2
    for (int r = 0; r < 21; r++) begin
      base_of[3*r] = base_of[3*r+1] - base_of[3*r+2] + r % 5 - 2;
      write_relation(1'b1, 3 * r, 3 * r + 1, 3 * r + 2);
    end
    if (slots_used() != 63) fail("63 slots expected");

    // The 64th slot: spread 63 joins 1 and 4, each a leg of one spread
    base_of[63] = base_of[1] - base_of[4];
    write_relation(1'b1, 63, 1, 4);
    if (slots_used() != 64) fail("64 slots expected");
    open_all(1'b1);
    run_tops(100);
    settle_and_check();
    for (int n = 0; n < 40; n++) begin
      int i = $urandom_range(INSTRUMENTS - 1);
      book_change(i, 1'($urandom), $urandom_range(110, 150), $urandom_range(5, 1), $urandom_range(2
                  ), 1'b0);
    end
    settle_and_check();
    run_tops(80);
    settle_and_check();

    // Remove two relations and reuse their slots for new ones
    open_all(1'b0);
    run_tops(100);
    spread = relations[5].spread;
    write_relation(1'b0, relations[5].spread, relations[5].front, relations[5].back);
    write_relation(1'b0, 63, 1, 4);
    if (slots_used() != 60) fail("60 slots expected after removal");
    write_relation(1'b1, spread, 2, 5);
    write_relation(1'b1, 63, 17, 16);
    if (slots_used() != 64) fail("64 slots expected after reuse");
    open_all(1'b1);
    run_tops(100);
    settle_and_check();
    for (int n = 0; n < 40; n++) begin
      int i = $urandom_range(INSTRUMENTS - 1);
      book_change(i, 1'($urandom), $urandom_range(110, 150), $urandom_range(5, 1), $urandom_range(2
                  ), 1'b0);
      settle_and_check();
    end
    run_tops(50);
    settle_and_check();
  endtask

  // Step lengths of a strip outright: 30 is the back of spread 31 (32 - 30)
  // and the front of spread 33 (30 - 34), all with C = 0
  task automatic directed_cycles();
    reset_unit();
    number_instruments();
    base_of[30] = 1000;
    base_of[32] = 1000;
    base_of[34] = 1000;
    base_of[31] = 0;
    base_of[33] = 0;
    preload(30, SIDE_BUY, 95, 3);
    preload(30, SIDE_SELL, 105, 3);
    preload(32, SIDE_BUY, 100, 4);
    preload(32, SIDE_SELL, 110, 4);
    preload(31, SIDE_BUY, 5, 6);
    preload(31, SIDE_SELL, 8, 6);
    preload(33, SIDE_BUY, 2, 7);
    preload(33, SIDE_SELL, 4, 7);
    preload(34, SIDE_BUY, 93, 8);
    preload(34, SIDE_SELL, 94, 8);
    write_relation(1'b1, 31, 32, 30);
    write_relation(1'b1, 33, 30, 34);
    open_all(1'b1);
    fetch_reads = 0;
    run_tops(100);
    $display("implied cycles: activation of two relations, %0d reads, %0d cycles", fetch_reads,
             last_step_cycles);
    settle_and_check();

    // A new best bid of 30 moves the 31 ask, the 32 bid, the 33 bid and the
    // 34 bid, and its total comes with the level write
    book_change(30, SIDE_BUY, 97, 2, 0, 1'b0);
    fetch_reads = 0;
    run_tops(100);
    if (expected_tops.size() != 4) fail("four tops expected from a new best of 30");
    if (fetch_reads != 0) fail("total fetched after an add at a new best");
    $display("implied cycles: add at a new best, four tops, %0d cycles", last_step_cycles);
    if (last_step_cycles > STEP_BUDGET) begin
      fail($sformatf("tops step of %0d cycles, budget %0d", last_step_cycles, STEP_BUDGET));
    end
    settle_and_check();

    // The cancel empties that level, and the total of the new best is
    // fetched
    book_change(30, SIDE_BUY, 97, -2, 1, 1'b0);
    fetch_reads = 0;
    run_tops(100);
    if (expected_tops.size() != 4) fail("four tops expected from a best emptied by a cancel");
    if (fetch_reads != 1) fail($sformatf("%0d totals fetched, expected 1", fetch_reads));
    $display("implied cycles: cancel emptying the best, four tops and a fetch, %0d cycles",
             last_step_cycles);
    if (last_step_cycles > STEP_BUDGET_FETCH) begin
      fail($sformatf("tops step of %0d cycles, budget %0d", last_step_cycles, STEP_BUDGET_FETCH));
    end
    settle_and_check();

    // A new best ask of 34 moves tops of one relation only
    book_change(34, SIDE_SELL, 92, 1, 0, 1'b0);
    run_tops(100);
    $display("implied cycles: new best of a back leg, %0d tops, %0d cycles", expected_tops.size(),
             last_step_cycles);
    settle_and_check();

    // New bests of 30 as quick steps, armed with their writes. The later
    // ones meet a write of a source as soon as the hold falls, which must
    // leave their tops as the book was at the arm.
    port.quick_instr = LOCAL_INSTR_W'(30);
    idle_cycles(2);
    for (int k = 0; k < 6; k++) begin
      int disturbed_before = disturbed_steps;
      disturb_enable = k > 0;
      arm_write = 1'b1;
      book_change(30, SIDE_BUY, 98 + k, 1 + k, 0, 1'b0);
      run_tops($urandom_range(100, 60), 1'b1);
      if (expected_tops.size() != 4) fail("four tops expected from a quick step of 30");
      if (k == 0) begin
        $display("implied cycles: quick step of an add at a new best, four tops, %0d cycles %s",
                 last_step_cycles, "after the write");
        if (last_step_cycles > QUICK_BUDGET) begin
          fail($sformatf("quick step of %0d cycles, budget %0d", last_step_cycles, QUICK_BUDGET));
        end
      end
      settle_and_check();

      // The source write beside the step is a message of its own, whose
      // tops follow in a step of their own
      if (disturbed_steps != disturbed_before) begin
        disturb_enable = 1'b0;
        run_tops(100);
        settle_and_check();
      end
    end
    disturb_enable = 1'b0;
    $display("implied cycles: %0d quick steps with a source write beside them", disturbed_steps);
  endtask

  // Phase writes for instruments without a slot, and a relation added over
  // a book that changed before the relation existed
  task automatic directed_unknown();
    int list[$];
    reset_unit();
    number_instruments();
    base_of[40] = 1000;
    base_of[41] = 1000;
    base_of[42] = 0;
    set_phase(40, 1'b1);
    book_change(40, SIDE_BUY, 130, 5, 0, 1'b0);
    book_change(40, SIDE_BUY, 131, 2, 0, 1'b0);
    book_change(40, SIDE_BUY, 131, -2, 1, 1'b0);
    book_change(41, SIDE_SELL, 100, 6, 0, 1'b0);
    book_change(42, SIDE_SELL, 40, 1, 0, 1'b0);
    settle_and_check();
    if (port.dirty !== 1'b0) fail("dirty without relations");
    write_relation(1'b1, 42, 40, 41);
    open_all(1'b1);
    run_tops(100);

    // S bid 130 - 100 = 30 with min(5, 6), F ask 40 + 100 = 140 and K bid
    // 130 - 40 = 90, both limited by the S ask of 1
    list = '{global_of[40], 1, 1, 140, 1, global_of[41], 0, 1, 90, 1, global_of[42], 0, 1, 30, 5};
    expect_tops(list, "fetched totals");
    settle_and_check();

    // A best that moves to a level never written, then read by the engine
    best_only(41, SIDE_SELL, 99, 11);
    settle_and_check();
    book_read(41, SIDE_SELL, 99, 1'b0);
    fetch_reads = 0;
    run_tops(100);
    if (fetch_reads != 0) fail("total fetched after the engine read it");
    list = '{global_of[40], 1, 1, 139, 1, global_of[42], 0, 1, 31, 5};
    expect_tops(list, "read total");
    // The same with a read under read_occupied, then one not made because
    // its level is empty, so the total is fetched
    best_only(41, SIDE_SELL, 97, 1);
    book_read(41, SIDE_SELL, 97, 1'b1);
    fetch_reads = 0;
    run_tops(100);
    if (fetch_reads != 0) fail("total fetched after a read under read_occupied");
    best_only(41, SIDE_SELL, 96, 3);
    book_read(41, SIDE_SELL, 95, 1'b1);
    fetch_reads = 0;
    run_tops(100);
    if (fetch_reads != 1) fail("total not fetched after a read that was not made");

    // A level write a cycle after the best write gives the total too
    book_change(41, SIDE_SELL, 94, 2, 2, 1'b0);
    fetch_reads = 0;
    run_tops(100);
    if (fetch_reads != 0) fail("total fetched after a later level write");
    settle_and_check();
  endtask

  // ==========================================================================
  // Random stream
  // ==========================================================================

  // Eight strips of four outrights with three spreads each, and eight
  // outrights without spreads
  // Spread books sit near zero, outright books near the middle of the band
  function automatic int random_level(int instr, bit side);
    bit spread_book = instr < 56 && instr % 7 >= 4;
    if ($urandom_range(49) == 0) return $urandom_range(1) ? 0 : LEVELS - 1;
    if (spread_book) return side ? $urandom_range(40, 10) : $urandom_range(30, 0);
    return side ? $urandom_range(150, 118) : $urandom_range(132, 100);
  endfunction

  task automatic random_setup();
    reset_unit();
    number_instruments();
    for (int i = 0; i < INSTRUMENTS; i++) begin
      base_of[i] = (i < 56 && i % 7 >= 4) ? longint'($urandom_range(40)) - 20 :
          1000 + longint'($urandom_range(40));
      for (int d = 0; d < 2; d++) begin
        repeat ($urandom_range(4)) begin
            preload(i, 1'(d), random_level(i, 1'(d)), $urandom_range(50, 1));
            end
      end
    end
    for (int s = 0; s < 8; s++) begin
      for (int k = 0; k < 3; k++) begin
        write_relation(1'b1, 7 * s + 4 + k, 7 * s + k, 7 * s + k + 1);
      end
    end
    open_all(1'b1);
    run_tops(100);
    settle_and_check();
  endtask

  task automatic random_config();
    int pick;
    int spread, front, back;
    bit found;
    open_all(1'b0);
    if (expect_dirty) run_tops(100);
    if (relations.size() > 0 && $urandom_range(1)) begin
      pick = $urandom_range(relations.size() - 1);
      write_relation(1'b0, relations[pick].spread, relations[pick].front, relations[pick].back);
    end else begin
      found = 1'b0;
      for (int tries = 0; tries < 200 && !found; tries++) begin
        spread = $urandom_range(INSTRUMENTS - 1);
        front  = $urandom_range(INSTRUMENTS - 1);
        back   = $urandom_range(INSTRUMENTS - 1);
        if (spread == front || spread == back || front == back) continue;
        if (holds_slot(spread) || is_spread(front) || is_spread(back)) continue;
        if (spreads_of(front) >= 2 || spreads_of(back) >= 2) continue;
        found = 1'b1;
        foreach (relations[r]) begin
          if ((relations[r].front == front && relations[r].back == back) ||
              (relations[r].front == back && relations[r].back == front))
            found = 1'b0;
        end
        if (found && slots_used() + 1 + !holds_slot(front) + !holds_slot(back) > RELATION_SLOTS)
          found = 1'b0;
      end
      if (found) write_relation(1'b1, spread, front, back);
    end
    for (int i = 0; i < INSTRUMENTS; i++) begin
      if (holds_slot(i) && $urandom_range(99) < 90) set_phase(i, 1'b1);
    end
    run_tops(100);
    settle_and_check();
  endtask

  task automatic random_stream(int count);
    random_setup();
    disturb_enable = 1'b1;
    for (int n = 0; n < count; n++) begin
      int choice = $urandom_range(99);
      int i = $urandom_range(INSTRUMENTS - 1);
      bit side = 1'($urandom);
      if (choice < 35) begin
        int level = random_level(i, side);
        book_change(i, side, level, $urandom_range(20, 1), $urandom_range(2), 1'($urandom));
      end else if (choice < 60) begin
        int level = model_best[i][side].valid && $urandom_range(
            3
        ) != 0 ? model_best[i][side].level : random_level(
            i, side
        );
        book_change(i, side, level, -longint'($urandom_range(30, 1)), $urandom_range(2),
                    1'($urandom));
      end else if (choice < 68) begin
        int level = model_best[i][side].valid && $urandom_range(
            1
        ) ? model_best[i][side].level : $urandom_range(
            255
        );
        book_read(i, side, level, 1'($urandom));
      end else if (choice < 72) begin
        book_same(i, side);
      end else if (choice < 76) begin
        int level = random_level(i, side);
        best_only(i, side, level, $urandom_range(40, 1));
      end else if (choice < 82) begin
        set_phase(i, 1'($urandom));
        run_tops($urandom_range(100, 30));
      end else if (choice < 84) begin
        random_config();
      end else begin
        idle_cycles($urandom_range(2));
      end
      if (!fetch_due && $urandom_range(3) == 0) settle_and_check();
      if (expect_dirty && $urandom_range(2) == 0) begin
        run_tops($urandom_range(100, 20));
        settle_and_check();
      end
    end
    run_tops(100);
    settle_and_check();
  endtask

  // ==========================================================================
  // Wide steps
  // ==========================================================================

  // Instrument numbers drawn at random, so that neither the local index nor
  // the order of the relation writes gives the rank
  task automatic shuffle_instruments();
    bit taken[int];
    for (int i = 0; i < INSTRUMENTS; i++) begin
      int number;
      do number = $urandom_range(NUM_INSTRUMENTS - 1); while (taken.exists(number));
      taken[number] = 1'b1;
      global_of[i] = number;
    end
  endtask

  bit spread_book[INSTRUMENTS];

  function automatic int wide_level(int instr, bit side);
    if (spread_book[instr]) return side ? $urandom_range(40, 10) : $urandom_range(30, 0);
    return side ? $urandom_range(150, 118) : $urandom_range(132, 100);
  endfunction

  // Strips of outrights joined by spreads, the longer ones closed to a ring
  // so that every outright is a leg of two spreads. Ring 1 puts all slots in
  // one ring of RELATION_SLOTS / 2 outrights.
  task automatic wide_setup(bit ring);
    int free[$];
    int pending[$][3];
    int used = 0;
    reset_unit();
    shuffle_instruments();
    for (int i = 0; i < INSTRUMENTS; i++) free.push_back(i);
    free.shuffle();

    // Strip plan
    while (used < RELATION_SLOTS && free.size() >= 3) begin
      int left = RELATION_SLOTS - used;
      int length = ring ? RELATION_SLOTS / 2 : $urandom_range(8, 2);
      bit closed;
      int outright[$];
      if (2 * length - 1 > left) length = (left + 1) / 2;
      if (length < 2) break;
      closed = (ring || $urandom_range(1)) && length >= 3 && 2 * length <= left;
      if (free.size() < 2 * length) break;
      repeat (length) outright.push_back(free.pop_front());
      for (int k = 0; k < length - (closed ? 0 : 1); k++) begin
        pending.push_back('{free.pop_front(), outright[k], outright[(k+1)%length]});
      end
      used += closed ? 2 * length : 2 * length - 1;
    end

    // Books, then the relations in random order
    for (int i = 0; i < INSTRUMENTS; i++) spread_book[i] = 1'b0;
    foreach (pending[r]) spread_book[pending[r][0]] = 1'b1;
    for (int i = 0; i < INSTRUMENTS; i++) begin
      base_of[i] = spread_book[i] ? longint'($urandom_range(40)) - 20 :
          1000 + longint'($urandom_range(40));
      for (int d = 0; d < 2; d++) begin
        repeat ($urandom_range(3, 1)) preload(i, 1'(d), wide_level(i, 1'(d)), $urandom_range(50, 1));
      end
    end
    pending.shuffle();
    foreach (pending[r]) write_relation(1'b1, pending[r][0], pending[r][1], pending[r][2]);
    if (ring && slots_used() != RELATION_SLOTS) fail($sformatf("ring of %0d slots", slots_used()));
    open_all(1'b1);
    run_tops(100);
    settle_and_check();
  endtask

  // New best or a change of the best total of one side, without a fetch
  task automatic wide_change(int instr);
    bit side = 1'($urandom);
    int level;
    if (model_best[instr][side].valid && $urandom_range(2) != 0) begin
      level = model_best[instr][side].level;
      if ($urandom_range(1) && level_total[instr][side][level] > 1) begin
        book_change(instr, side, level, -longint'($urandom_range(level_total[instr][side][level] - 1,
                                                                  1)), $urandom_range(2), 1'b0);
        return;
      end
    end else begin
      level = wide_level(instr, side);
    end
    book_change(instr, side, level, $urandom_range(20, 1), $urandom_range(2), 1'b0);
  endtask

  // Related instruments in random order
  function automatic void related_list(output int list[$]);
    list.delete();
    for (int i = 0; i < INSTRUMENTS; i++) if (holds_slot(i)) list.push_back(i);
    list.shuffle();
  endfunction

  // Steps over 2 to every slot: best changes of 1 to all related
  // instruments, and activity changes of 1 to all of them
  task automatic wide_steps(int rounds, int go_percent);
    int list[$];
    for (int n = 0; n < rounds; n++) begin
      int choice = $urandom_range(9);
      int count;
      related_list(list);
      case ($urandom_range(5))
        0:       count = 1;
        1:       count = 2;
        2:       count = 3;
        3:       count = $urandom_range(8, 4);
        4:       count = $urandom_range(list.size(), 9);
        default: count = list.size();
      endcase
      if (choice < 7) begin
        for (int k = 0; k < count; k++) wide_change(list[k]);
      end else begin
        for (int k = 0; k < count; k++) set_phase(list[k], 1'b0);
        run_tops(go_percent);
        for (int k = 0; k < count; k++) set_phase(list[k], 1'b1);
      end
      run_tops(go_percent);
      if ($urandom_range(3) == 0) settle_and_check();
    end
  endtask

  // Steps of 3, 4, 5, 7 and every slot on the ring: activity of one
  // relation, a best of a leg of two spreads, activity of such a leg and of
  // two legs of one spread, then a best of every related instrument
  task automatic wide_directed(int go_percent);
    int list[$];
    relation_t r = relations[$urandom_range(relations.size() - 1)];
    set_phase(r.spread, 1'b0);
    run_tops(go_percent);
    set_phase(r.spread, 1'b1);
    run_tops(go_percent);
    wide_change(r.front);
    run_tops(go_percent);
    set_phase(r.back, 1'b0);
    run_tops(go_percent);
    set_phase(r.back, 1'b1);
    run_tops(go_percent);
    set_phase(r.front, 1'b0);
    set_phase(r.back, 1'b0);
    run_tops(go_percent);
    set_phase(r.front, 1'b1);
    set_phase(r.back, 1'b1);
    run_tops(go_percent);
    related_list(list);
    foreach (list[k]) wide_change(list[k]);
    run_tops(go_percent);
    settle_and_check();
  endtask

  // Slot counts that the wide tests must reach
  task automatic wide_reach(bit queue_full);
    int sizes[] = '{3, 4, 5, 7, RELATION_SLOTS};
    foreach (sizes[k]) begin
      if (slot_steps[sizes[k]] == 0) fail($sformatf("no tops step over %0d slots", sizes[k]));
    end
    if (odd_steps == 0) fail("no tops step with an odd count of tops");
    if (queue_full && queue_full_steps == 0) fail("no tops step went past a full tops queue");
  endtask

  task automatic wide_test(int rounds, bit stretches);
    go_mode = 0;
    wide_setup(1'b1);
    go_mode = stretches;
    wide_directed(stretches ? 80 : 100);
    go_mode = 0;
    wide_steps(rounds, stretches ? 90 : 100);
    go_mode = stretches;
    wide_steps(rounds, stretches ? 70 : 40);
    go_mode = 0;
    wide_setup(1'b0);
    go_mode = stretches;
    wide_steps(rounds, stretches ? 80 : 60);
    go_mode = 0;
    run_tops(100);
    settle_and_check();
    wide_reach(stretches);
  endtask

  // ==========================================================================
  // Quick steps back to back
  // ==========================================================================

  // Every message is one write at the best of a related book, armed as a
  // quick step as soon as tops_hold allows, so a step is armed in the last
  // slot read of the step before and waits behind it while go is low. The
  // writes go to hot_instr alone, or to any related instrument when it is
  // negative. As the command engine does, the bench names the instrument of
  // the next message on quick_instr in the cycle after an arm, and arms it
  // only once it has stood for two cycles.
  task automatic quick_burst(int messages, int go_percent, int hot_instr);
    implied_top_t burst_tops [$];
    int           step_tops  [$];
    event_t       got        [$];
    int           got_steps  [$];
    int           list       [$];
    int           sent = 0;
    int           done_count = 0;
    int           in_this_step = 0;
    int           behind = 0;
    int           switched = 0;
    int           cycles = 0;
    bit           armed_last = 1'b0;
    int           at = 0;
    int           index = 0;
    int           next_instr;
    int           last_instr = -1;
    int           named_cycles = 0;

    related_list(list);
    next_instr = hot_instr >= 0 ? hot_instr : list[$urandom_range(list.size() - 1)];
    port.quick_instr = LOCAL_INSTR_W'(next_instr);
    in_step = 1'b1;
    while (sent < messages || done_count < sent) begin
      bit done_now;
      idle_book();

      // Instrument of the next message
      if (armed_last) begin
        int instr = hot_instr >= 0 ? hot_instr : list[$urandom_range(list.size() - 1)];
        if (instr != next_instr) begin
          next_instr       = instr;
          port.quick_instr = LOCAL_INSTR_W'(instr);
          named_cycles     = 0;
        end
      end

      port.go = next_go(go_percent);
      book.best_instr = port.fetch_instr;
      #1;
      if (port.fetch_read) fail("fetch by a quick step");
      if (port.tops_emit) begin
        if (!port.go) fail("implied top emitted without go");
        got.push_back(port.tops_evt);
        in_this_step++;
      end
      done_now = port.tops_done === 1'b1;
      if (done_now) begin
        if (!port.go) fail("tops done without go");
        if (done_count >= sent) fail("tops done without an armed step");
        got_steps.push_back(in_this_step);
        in_this_step = 0;
        done_count++;
      end

      // Next message
      if (sent < messages && !port.tops_hold && !armed_last && named_cycles >= 2 &&
          $urandom_range(9) != 0) begin
        int  instr = next_instr;
        bit  side = 1'($urandom);
        int  level;
        bit  moved;
        longint delta = $urandom_range(15, 1);
        snapshot();
        if (model_best[instr][side].valid && $urandom_range(1)) begin
          level = model_best[instr][side].level;
          if ($urandom_range(1) && level_total[instr][side][level] > 1) begin
            delta = -longint'($urandom_range(level_total[instr][side][level] - 1, 1));
          end
        end else if (model_best[instr][side].valid) begin
          int step = $urandom_range(2, 1);
          level = model_best[instr][side].level;
          level = side == SIDE_BUY ? level + step : level - step;
          if (level < 0 || level >= LEVELS) level = model_best[instr][side].level;
        end else begin
          level = wide_level(instr, side);
        end
        level_total[instr][side][level] += delta;
        moved = !model_best[instr][side].valid || model_best[instr][side].level != level;
        model_best[instr][side] = scan_best(instr, side);
        if (moved) begin
          book.best_write       = 1'b1;
          book.best_write_instr = LOCAL_INSTR_W'(instr);
          book.best_write_side  = side;
          book.best_write_value = '{valid: 1'b1, level: LEVEL_W'(level)};
        end
        book.write               = 1'b1;
        book.write_instr         = LOCAL_INSTR_W'(instr);
        book.write_side          = side;
        book.write_level         = LEVEL_W'(level);
        book.write_entry.visible = TOTAL_W'(level_total[instr][side][level]);
        port.quick_arm           = 1'b1;
        last_write_at            = cycle_now;
        note_changes();
        expected_step();
        last_step_slots = take_formed();
        if (last_step_slots > widest_step) widest_step = last_step_slots;
        slot_steps[last_step_slots]++;
        if (expected_tops.size() % 2 == 1) odd_steps++;
        if (trace) begin
          $display("%0t quick arm %0d: %0d/%0d level %0d by %0d, moved %b, %0d tops", $time, sent,
                   instr, side, level, delta, moved, expected_tops.size());
        end
        foreach (expected_tops[t]) burst_tops.push_back(expected_tops[t]);
        step_tops.push_back(expected_tops.size());
        if (done_count < sent) behind++;
        if (sent > 0 && instr != last_instr) switched++;
        last_instr = instr;
        ops_count++;
        sent++;
        armed_last = 1'b1;
      end else begin
        armed_last = 1'b0;
      end
      if (trace) begin
        $display("%0t burst go %b hold %b/%b arm %b emit %b done %b sent %0d done %0d", $time,
                 port.go, port.tops_hold, port.tops_hold_next, port.quick_arm, port.tops_emit,
                 done_now, sent, done_count);
      end

      finish_cycle(1'b0, 0);
      cycles++;
      named_cycles++;
      if (cycles > TOPS_WATCHDOG * 4) begin
        fail($sformatf("quick steps stopped: %0d of %0d sent, %0d done", sent, messages,
                       done_count));
        break;
      end
    end
    in_step = 1'b0;
    port.go = 1'b1;
    tops_steps += done_count;

    // Events of each step in order, two tops an event
    foreach (step_tops[k]) begin
      int want_events = (step_tops[k] + 1) / 2;
      int have_events = k < got_steps.size() ? got_steps[k] : 0;
      if (have_events != want_events) begin
        fail($sformatf("quick step %0d: %0d implied top events, expected %0d", k, have_events,
                       want_events));
      end
      for (int e = 0; e < want_events; e++) begin
        implied_pair_t pair;
        pair       = '0;
        pair.first = burst_tops[at+2*e];
        if (2 * e + 1 < step_tops[k]) begin
          pair.two    = 1'b1;
          pair.second = burst_tops[at+2*e+1];
        end
        if (e >= have_events) begin
          fail($sformatf("quick step %0d: missing event %0d, %s", k, e, pair_text(pair)));
        end else if (got[index+e] !== implied_top_event(pair, 1'b0)) begin
          fail($sformatf("quick step %0d: event %0d is %s, expected %s", k, e,
                         pair_text(event_implied_pair(got[index+e])), pair_text(pair)));
        end
      end
      at += step_tops[k];
      index += have_events;
    end
    tops_seen += burst_tops.size();

    // No late event, and the marks of every write cleared by its own step
    expect_dirty = 1'b0;
    fetch_due = 1'b0;
    idle_cycles(CAND_LATENCY + 2);
    if (port.dirty !== 1'b0) fail("dirty after the quick steps");
    if (quiet !== 1'b1) fail("not quiet after the quick steps");
    $display("implied quick: %0d quick steps, %0d armed behind a running step, %0d %s", sent,
             behind, switched, "on another instrument than the step before");
    if (behind == 0) fail("no quick step armed behind a running step");
    if (hot_instr < 0 && switched == 0) fail("every quick step on one instrument");
  endtask

  // An outright of the ring, a leg of two spreads
  function automatic int ring_outright();
    int list[$];
    related_list(list);
    foreach (list[k]) if (spreads_of(list[k]) == 2) return list[k];
    return list[0];
  endfunction

  task automatic quick_test(int messages, bit mixed);
    int list[$];
    int hot;
    wide_setup(1'b1);
    hot = mixed ? -1 : ring_outright();
    go_mode = 0;
    quick_burst(messages, 100, hot);
    quick_burst(messages, 50, hot);
    go_mode = 1;
    go_low_longest = 20;
    quick_burst(messages, 80, hot);
    go_mode = 0;
    settle_and_check();
    if (slot_steps[4] == 0) fail("no quick step over four slots");
    if (!mixed) return;

    // Strips with some relations inactive
    wide_setup(1'b0);
    related_list(list);
    for (int k = 0; k < 3; k++) set_phase(list[k], 1'b0);
    run_tops(100);
    go_mode = 1;
    quick_burst(messages, 70, -1);
    go_mode = 0;
    settle_and_check();
  endtask

  // ==========================================================================
  // Main
  // ==========================================================================

  initial begin
    automatic string test = "random";
    automatic int count = 3000;
    void'($value$plusargs("TEST=%s", test));
    void'($value$plusargs("OPS=%d", count));
    trace = $test$plusargs("TRACE");

    case (test)
      "directed": begin
        directed_basic();
        directed_edges();
        directed_two_relations();
        directed_unknown();
      end
      "slots":  directed_slots();
      "cycles": directed_cycles();
      "random": random_stream(count);
      "wide":   wide_test(count, 1'b0);
      "wide_go": wide_test(count, 1'b1);
      "quick_hot": quick_test(count, 1'b0);
      "quick_mixed": quick_test(count, 1'b1);
      default:  fail($sformatf("unknown test %s", test));
    endcase

    $display("implied %s: %0d book operations, %0d relation writes, %0d probes (%0d candidates)",
             test, ops_count, config_count, probe_count, cand_seen);
    $display("implied %s: longest tops step %0d cycles", test, longest_step);
    $display("implied %s: %0d tops steps, %0d tops, %0d fetch reads, %0d ties, %0d summed", test,
             tops_steps, tops_seen, fetch_total, tie_seen, sum_seen);
    $display("implied %s: %0d steps with a level write beside them", test, disturbed_steps);
    $display("implied %s: widest step %0d slots, %0d steps with an odd count of tops", test,
             widest_step, odd_steps);
    $display("implied %s: deepest backlog %0d tops, %0d go-low cycles with tops owed, %0d steps %s",
             test, deepest_backlog, go_low_owed, queue_full_steps, "past a full tops queue");
    if (tops_seen == 0 || cand_seen == 0) fail("nothing checked");
    if (errors == 0) $display("TEST PASSED");
    else $error("TEST FAILED: %0d errors", errors);
    $finish;
  end

endmodule
