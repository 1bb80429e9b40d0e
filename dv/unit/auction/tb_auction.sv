// ============================================================================
// tb_auction.sv : uncross price search against a brute-force model
// ============================================================================

module tb_auction;

  localparam int LEVELS = 256;
  localparam int QUADS = LEVELS / 4;
  localparam int TOTAL_W = 33;
  localparam int CUM_W = 41;
  localparam int REF_W = 34;
  localparam int WATCHDOG = 4_000_000;

  // Cycle figures of the unit specification
  localparam int TURN_CYCLES  = 2;
  localparam int RESULT_DELAY = 16;
  localparam int FIXED_CYCLES = 20;

  localparam longint TOTAL_MAX = (longint'(1) << TOTAL_W) - 1;
  localparam longint REF_MAX = (longint'(1) << (REF_W - 1)) - 1;
  localparam longint REF_MIN = -(longint'(1) << (REF_W - 1));

  logic clk = 1'b0;
  logic rst_n = 1'b0;

  always #1 clk = !clk;

  // ==========================================================================
  // Unit under test
  // ==========================================================================
  logic                                 start;
  logic signed [REF_W-1:0]              ref_level;
  logic                                 quad_valid;
  logic                                 quad_side;
  logic        [      5:0]              quad_index;
  logic        [      3:0][TOTAL_W-1:0] quad_total;
  logic                                 side_end;
  logic                                 quad_ready;
  logic                                 busy;
  logic                                 result_valid;
  logic                                 crossed;
  logic        [      7:0]              price_level;
  logic        [CUM_W-1:0]              volume;
  logic        [CUM_W-1:0]              imbalance;
  logic                                 surplus_side;

  hsm_auction u_dut (
      .clk         (clk),
      .rst_n       (rst_n),
      .start       (start),
      .ref_level   (ref_level),
      .quad_valid  (quad_valid),
      .quad_side   (quad_side),
      .quad_index  (quad_index),
      .quad_total  (quad_total),
      .side_end    (side_end),
      .quad_ready  (quad_ready),
      .busy        (busy),
      .result_valid(result_valid),
      .crossed     (crossed),
      .price_level (price_level),
      .volume      (volume),
      .imbalance   (imbalance),
      .surplus_side(surplus_side)
  );

  // Outputs are read as they were just before each rising edge
  clocking cb @(posedge clk);
    default input #1step;
    input start, quad_valid, side_end;
    input quad_ready, busy, result_valid, crossed, price_level, volume, imbalance, surplus_side;
  endclocking

  // ==========================================================================
  // Books and expected results
  // ==========================================================================
  typedef struct {
    longint bid[LEVELS];
    longint offer[LEVELS];
    longint reference;
    string  name;
  } book_t;

  typedef struct {
    bit     crossed;
    int     level;
    longint volume;
    longint imbalance;
    bit     surplus;
    int     rule;
  } result_t;

  // Every level is tried, and the rule that picked the winner is kept for coverage
  function automatic result_t search(book_t book);
    result_t result;
    longint demand[LEVELS];
    longint supply[LEVELS];
    longint executable[LEVELS];
    longint difference[LEVELS];
    longint distance[LEVELS];
    longint running;
    longint best_volume = 0;
    longint best_imbalance = -1;
    longint best_distance = -1;
    int tied;

    running = 0;
    for (int p = LEVELS - 1; p >= 0; p--) begin
      running += book.bid[p];
      demand[p] = running;
    end
    running = 0;
    for (int p = 0; p < LEVELS; p++) begin
      running += book.offer[p];
      supply[p] = running;
    end
    for (int p = 0; p < LEVELS; p++) begin
      executable[p] = demand[p] < supply[p] ? demand[p] : supply[p];
      difference[p] = demand[p] > supply[p] ? demand[p] - supply[p] : supply[p] - demand[p];
      distance[p]   = longint'(p) > book.reference ? longint'(p) - book.reference : book.reference - longint'(p);
      if (executable[p] > best_volume) best_volume = executable[p];
    end

    result = '{default: 0};
    if (best_volume == 0) return result;

    // Rule by rule over the levels the rule before left
    tied = 0;
    for (int p = 0; p < LEVELS; p++)
    if (executable[p] == best_volume) begin
      tied++;
      if (best_imbalance < 0 || difference[p] < best_imbalance) best_imbalance = difference[p];
    end
    result.rule = tied == 1 ? 1 : 0;
    tied = 0;
    for (int p = 0; p < LEVELS; p++)
    if (executable[p] == best_volume && difference[p] == best_imbalance) begin
      tied++;
      if (best_distance < 0 || distance[p] < best_distance) best_distance = distance[p];
    end
    if (result.rule == 0 && tied == 1) result.rule = 2;
    tied = 0;
    for (int p = LEVELS - 1; p >= 0; p--)
    if (executable[p] == best_volume && difference[p] == best_imbalance && distance[p] == best_distance) begin
      tied++;
      result.level = p;
    end
    if (result.rule == 0) result.rule = tied == 1 ? 3 : 4;

    result.crossed   = 1;
    result.volume    = best_volume;
    result.imbalance = best_imbalance;
    result.surplus   = supply[result.level] > demand[result.level];
    return result;
  endfunction

  function automatic int quads_of(book_t book, bit both);
    int count = 0;
    for (int q = 0; q < QUADS; q++) begin
      bit used = 0;
      for (int i = 0; i < 4; i++) used |= book.offer[4*q+i] != 0 || (both && book.bid[4*q+i] != 0);
      count += used;
    end
    return count;
  endfunction

  // ==========================================================================
  // Driver
  // ==========================================================================
  int     errors = 0;
  int     checked = 0;
  int     gap_percent = 30;
  int     gap_max = 3;
  longint cycle = 0;

  // Measured per uncross by the monitor
  longint start_cycle;
  longint end_cycle;
  longint last_end_cycle;
  int     ends_taken;
  int     idle_cycles;
  longint gap_cycle;
  bit     waiting;

  // Coverage of the cases the books reached
  int     rule_count       [5];
  int     no_cross_count;
  int     edge_count       [2];
  int     outside_count;
  int     surplus_count    [2];
  int     wide_count;
  longint longest;

  task automatic idle_inputs();
    start      = 1'b0;
    quad_valid = 1'b0;
    side_end   = 1'b0;
  endtask

  task automatic random_gap();
    if ($urandom_range(99) < gap_percent) repeat ($urandom_range(gap_max, 1)) @(negedge clk);
  endtask

  // Present one quad or side end and hold it until taken
  task automatic present(bit is_end, bit side, int index, longint totals[4]);
    random_gap();
    quad_valid = !is_end;
    side_end   = is_end;
    quad_side  = side;
    quad_index = 6'(index);
    for (int i = 0; i < 4; i++) quad_total[i] = TOTAL_W'(totals[i]);
    do @(cb); while (!cb.quad_ready);
    @(negedge clk);
    quad_valid = 1'b0;
    side_end   = 1'b0;
    // Stale data on the bus between quads
    quad_index = 6'($urandom);
    foreach (quad_total[i]) quad_total[i] = {$urandom, $urandom};
  endtask

  task automatic feed(book_t book);
    longint totals[4];
    for (int q = 0; q < QUADS; q++) begin
      bit used = 0;
      for (int i = 0; i < 4; i++) begin
        totals[i] = book.offer[4*q+i];
        used |= totals[i] != 0;
      end
      if (used) present(0, 1, q, totals);
    end
    present(1, 1, 0, totals);
    for (int q = QUADS - 1; q >= 0; q--) begin
      bit used = 0;
      for (int i = 0; i < 4; i++) begin
        totals[i] = book.bid[4*q+i];
        used |= totals[i] != 0 || book.offer[4*q+i] != 0;
      end
      if (used) present(0, 0, q, totals);
    end
    present(1, 0, 0, totals);
  endtask

  task automatic uncross(book_t book);
    result_t want;
    int guard = 0;
    want = search(book);

    while (busy) @(negedge clk);

    start     = 1'b1;
    ref_level = REF_W'(book.reference);
    @(negedge clk);
    idle_inputs();
    ref_level = REF_W'($urandom);
    feed(book);
    while (waiting && guard < 100_000) begin
      @(negedge clk);
      guard++;
    end
    if (waiting) begin
      errors++;
      $display("ERROR: %s: no result", book.name);
      waiting = 0;
      return;
    end
    compare(book, want);
    checked++;
  endtask

  // ==========================================================================
  // Monitor
  // ==========================================================================
  logic             got_cross;
  logic [      7:0] got_level;
  logic [CUM_W-1:0] got_volume;
  logic [CUM_W-1:0] got_imbalance;
  logic             got_surplus;

  int value_errors, handshake_errors, latency_errors;

  function automatic void fail(string text);
    errors++;
    if (errors < 20) $display("ERROR: cycle %0d: %s", cycle, text);
  endfunction

  // Windows and busy, counted from the start cycle as cycle 0
  always @(cb) begin
    cycle++;
    if (cycle > WATCHDOG) $fatal(1, "watchdog: %0d cycles", cycle);
    if (!rst_n) begin
      waiting   = 0;
      gap_cycle = -1;
    end else begin
      bit offer_window, bid_window, in_cycle_zero;
      offer_window  = waiting && cycle > start_cycle && ends_taken == 0;
      bid_window    = waiting && ends_taken == 1 && cycle > gap_cycle;
      in_cycle_zero = waiting && cycle == start_cycle;

      if (cb.start && !cb.busy) begin
        if (waiting) fail("start while an uncross is in work");
        waiting = 1;
        start_cycle = cycle;
        ends_taken = 0;
        idle_cycles = 0;
        gap_cycle = -1;
        in_cycle_zero = 1;
        offer_window = 0;
      end

      if (cb.busy !== (waiting && !in_cycle_zero)) begin
        handshake_errors++;
        fail($sformatf("busy %b, expected %b", cb.busy, waiting && !in_cycle_zero));
      end
      if (cb.quad_ready !== (offer_window || bid_window)) begin
        handshake_errors++;
        fail($sformatf(
             "quad_ready %b, expected %b (offer window %b, bid window %b)",
             cb.quad_ready,
             offer_window || bid_window,
             offer_window,
             bid_window
             ));
      end

      if (cb.quad_ready && !cb.quad_valid && !cb.side_end) idle_cycles++;
      if (cb.quad_ready && cb.side_end) begin
        ends_taken++;
        if (ends_taken == 1) gap_cycle = cycle + TURN_CYCLES;
        last_end_cycle = cycle;
      end

      if (cb.result_valid) begin
        if (!waiting || ends_taken != 2) begin
          handshake_errors++;
          fail("result_valid with no uncross waiting for it");
        end else if (cycle != last_end_cycle + RESULT_DELAY) begin
          latency_errors++;
          fail($sformatf("result %0d cycles after the second side_end, expected %0d", cycle - last_end_cycle,
                         RESULT_DELAY));
        end
        got_cross     = cb.crossed;
        got_level     = cb.price_level;
        got_volume    = cb.volume;
        got_imbalance = cb.imbalance;
        got_surplus   = cb.surplus_side;
        end_cycle     = cycle;
        waiting       = 0;
      end
    end
  end

  // ==========================================================================
  // Checks
  // ==========================================================================
  task automatic compare(book_t book, result_t want);
    int offer_quads = quads_of(book, 0);
    int all_quads = quads_of(book, 1);
    longint taken = end_cycle - start_cycle;
    longint stated = offer_quads + all_quads + FIXED_CYCLES + idle_cycles;
    string text = "";
    if (got_cross !== want.crossed) text = {text, $sformatf(" cross %0b/%0b", got_cross, want.crossed)};
    if (got_level !== 8'(want.level)) text = {text, $sformatf(" price_level %0d/%0d", got_level, want.level)};
    if (got_volume !== CUM_W'(want.volume)) text = {text, $sformatf(" volume %0d/%0d", got_volume, want.volume)};
    if (got_imbalance !== CUM_W'(want.imbalance))
      text = {text, $sformatf(" imbalance %0d/%0d", got_imbalance, want.imbalance)};
    if (got_surplus !== want.surplus) text = {text, $sformatf(" surplus_side %0b/%0b", got_surplus, want.surplus)};
    if (text != "") value_errors++;
    if (text != "") fail($sformatf("%s, reference %0d (got/expected):%s", book.name, book.reference, text));
    if (taken != stated) latency_errors++;
    if (taken != stated)
      fail($sformatf(
           "%s took %0d cycles, stated %0d (%0d offer quads, %0d quads, %0d idle cycles)",
           book.name,
           taken,
           stated,
           offer_quads,
           all_quads,
           idle_cycles
           ));
    if (idle_cycles == 0 && taken > longest) longest = taken;
    if (!want.crossed) no_cross_count++;
    else begin
      rule_count[want.rule]++;
      surplus_count[want.surplus]++;
      if (want.level == 0) edge_count[0]++;
      if (want.level == LEVELS - 1) edge_count[1]++;
      if (want.volume >= (longint'(1) << 33)) wide_count++;
    end
    if (book.reference < 0 || book.reference >= LEVELS) outside_count++;
  endtask

  // The directed books state what decides them, so a book that stops
  // reaching its case fails instead of passing quietly
  task automatic expect_rule(book_t book, int rule);
    result_t want = search(book);
    if ((rule == 0 && want.crossed) || (rule != 0 && (!want.crossed || want.rule != rule))) begin
      errors++;
      $display("ERROR: directed book %s reaches rule %0d, cross %0b, not rule %0d", book.name, want.rule, want.crossed,
               rule);
    end
    uncross(book);
  endtask

  // ==========================================================================
  // Book builders
  // ==========================================================================
  function automatic book_t empty_book(string name, longint reference = 128);
    book_t book;
    foreach (book.bid[p]) begin
      book.bid[p]   = 0;
      book.offer[p] = 0;
    end
    book.reference = reference;
    book.name      = name;
    return book;
  endfunction

  function automatic longint random_total(longint limit);
    longint value = longint'({$urandom, $urandom}) & TOTAL_MAX;
    return 1 + value % limit;
  endfunction

  function automatic longint random_reference();
    case ($urandom_range(
        9
    ))
      0: return REF_MIN + $urandom_range(3);
      1: return REF_MAX - $urandom_range(3);
      2: return -longint'($urandom_range(400));
      3: return 255 + longint'($urandom_range(400));
      default: return longint'($urandom_range(LEVELS - 1));
    endcase
  endfunction

  function automatic book_t random_book(int kind, int number);
    book_t book = empty_book($sformatf("random %0d kind %0d", number, kind), random_reference());
    int split = $urandom_range(LEVELS - 1);
    case (kind)
      // Sparse, a few levels a side
      0: begin
        repeat ($urandom_range(8, 1)) book.bid[$urandom_range(LEVELS-1)] = random_total(1000);
        repeat ($urandom_range(8, 1)) book.offer[$urandom_range(LEVELS-1)] = random_total(1000);
      end
      // Dense, most levels of both sides
      1: begin
        for (int p = 0; p < LEVELS; p++) begin
          if ($urandom_range(99) < 70) book.bid[p] = random_total(65535 * 4);
          if ($urandom_range(99) < 70) book.offer[p] = random_total(65535 * 4);
        end
      end
      // One side only
      2: begin
        bit side = $urandom_range(1);
        for (int p = 0; p < LEVELS; p++)
        if ($urandom_range(99) < 40) begin
          if (side) book.offer[p] = random_total(5000);
          else book.bid[p] = random_total(5000);
        end
      end
      // Totals near the width of a level total
      3: begin
        for (int p = 0; p < LEVELS; p++) begin
          if ($urandom_range(99) < 50) book.bid[p] = TOTAL_MAX - $urandom_range(3);
          if ($urandom_range(99) < 50) book.offer[p] = TOTAL_MAX - $urandom_range(3);
        end
      end
      // Bids above and offers below a split, crossing wide
      4: begin
        for (int p = 0; p < LEVELS; p++) begin
          if (p >= split - 20 && $urandom_range(99) < 30) book.bid[p] = random_total(300);
          if (p <= split + 20 && $urandom_range(99) < 30) book.offer[p] = random_total(300);
        end
      end
      // Apart, never crossing
      5: begin
        for (int p = 0; p < LEVELS; p++) begin
          if (p < split && $urandom_range(99) < 20) book.bid[p] = random_total(300);
          if (p > split && $urandom_range(99) < 20) book.offer[p] = random_total(300);
        end
      end
      // Tiny totals so that volume and imbalance tie often
      6: begin
        repeat ($urandom_range(12, 1)) book.bid[$urandom_range(LEVELS-1)] = random_total(2);
        repeat ($urandom_range(12, 1)) book.offer[$urandom_range(LEVELS-1)] = random_total(2);
      end
      // Orders at the band edges only
      default: begin
        for (int i = 0; i < 4; i++) begin
          if ($urandom_range(1)) book.bid[i] = random_total(50);
          if ($urandom_range(1)) book.bid[LEVELS-1-i] = random_total(50);
          if ($urandom_range(1)) book.offer[i] = random_total(50);
          if ($urandom_range(1)) book.offer[LEVELS-1-i] = random_total(50);
        end
      end
    endcase
    return book;
  endfunction

  // ==========================================================================
  // Tests
  // ==========================================================================
  task automatic directed();
    book_t book;

    book = empty_book("empty book");
    expect_rule(book, 0);

    book = empty_book("bids only");
    book.bid[10] = 5;
    book.bid[200] = 7;
    expect_rule(book, 0);

    book = empty_book("offers only");
    book.offer[0] = 5;
    book.offer[255] = 9;
    expect_rule(book, 0);

    book = empty_book("no cross, adjacent levels");
    book.bid[127] = 40;
    book.offer[128] = 40;
    expect_rule(book, 0);

    book = empty_book("cross at one level");
    book.bid[90] = 30;
    book.offer[90] = 20;
    expect_rule(book, 1);

    // Volume 30 and imbalance 35 at 129 and 130
    book = empty_book("tied volume and imbalance, reference 128");
    book.bid[130] = 30;
    book.bid[128] = 20;
    book.offer[126] = 25;
    book.offer[129] = 40;
    expect_rule(book, 3);

    // Volume 10 at levels 50 to 60, imbalance 5 below 60 and 2 at 60
    book = empty_book("tied volume, imbalance decides", 0);
    book.bid[60] = 12;
    book.bid[59] = 3;
    book.offer[50] = 10;
    expect_rule(book, 2);

    book = empty_book("tied volume and imbalance, reference decides", 44);
    book.bid[60] = 10;
    book.offer[40] = 10;
    expect_rule(book, 3);

    // The levels left by the first two rules are always contiguous, so an
    // integer reference never leaves two levels at equal distance
    book = empty_book("reference inside a three-level tie", 45);
    book.bid[46] = 10;
    book.offer[44] = 10;
    expect_rule(book, 3);

    book = empty_book("reference below the band", -1000);
    book.bid[200] = 10;
    book.offer[20] = 10;
    expect_rule(book, 3);

    book = empty_book("reference above the band", 1000);
    book.bid[200] = 10;
    book.offer[20] = 10;
    expect_rule(book, 3);

    book = empty_book("reference at the signed limit", REF_MIN);
    book.bid[255] = 3;
    book.offer[0] = 3;
    expect_rule(book, 3);

    book = empty_book("reference at the positive limit", REF_MAX);
    book.bid[255] = 3;
    book.offer[0] = 3;
    expect_rule(book, 3);

    book = empty_book("cross at level 0", 200);
    book.bid[0] = 12;
    book.offer[0] = 5;
    book.offer[100] = 50;
    expect_rule(book, 1);

    book = empty_book("cross at level 255", 0);
    book.bid[255] = 5;
    book.bid[100] = 50;
    book.offer[255] = 12;
    expect_rule(book, 1);

    book = empty_book("offer surplus");
    book.bid[140] = 10;
    book.offer[120] = 30;
    book.offer[141] = 30;
    expect_rule(book, 3);

    book = empty_book("empty levels inside the crossed range", 7);
    book.bid[250] = 100;
    book.offer[3] = 100;
    expect_rule(book, 3);

    book = empty_book("widest totals on every level", 128);
    foreach (book.bid[p]) begin
      book.bid[p]   = TOTAL_MAX;
      book.offer[p] = TOTAL_MAX;
    end
    expect_rule(book, 3);

    book = empty_book("widest totals at the edges", 128);
    book.bid[255] = TOTAL_MAX;
    book.offer[0] = TOTAL_MAX;
    book.bid[0] = TOTAL_MAX;
    book.offer[255] = TOTAL_MAX;
    expect_rule(book, 3);

    book = empty_book("offer quad without bids, bid quad without offers", 30);
    book.offer[8] = 5;
    book.offer[9] = 6;
    book.bid[60] = 11;
    book.bid[61] = 1;
    expect_rule(book, 3);
  endtask

  task automatic random_books(int count);
    for (int n = 0; n < count; n++) begin
      book_t book = random_book($urandom_range(7), n);
      uncross(book);
    end
  endtask

  // Reset while quads are being fed, then a clean uncross
  task automatic reset_mid();
    book_t book = empty_book("crossing before reset");
    book.bid[90] = 30;
    book.offer[80] = 20;
    random_books(5);
    uncross(book);

    // Cut the next uncross in its offer pass
    book = random_book(1, 0);
    book.name = "first cycle after reset";
    while (busy) @(negedge clk);
    start     = 1'b1;
    ref_level = 34'sd100;
    @(negedge clk);
    start = 1'b0;
    for (int q = 0; q < 10; q++) begin
      quad_valid    = 1'b1;
      quad_side     = 1'b1;
      quad_index    = 6'(q);
      quad_total[0] = TOTAL_W'(q + 1);
      @(negedge clk);
    end
    rst_n = 1'b0;
    idle_inputs();
    repeat (3) @(negedge clk);
    if (busy !== 1'b0 || quad_ready !== 1'b0 || result_valid !== 1'b0 || crossed !== 1'b0 || price_level !== '0 ||
        volume !== '0 || imbalance !== '0 || surplus_side !== 1'b0) begin
      errors++;
      handshake_errors++;
      $display("ERROR: in reset busy %b quad_ready %b result_valid %b crossed %b price_level %0d volume %0d imbalance %0d surplus_side %b",
               busy, quad_ready, result_valid, crossed, price_level, volume, imbalance, surplus_side);
    end

    // Start in the first cycle after reset
    rst_n = 1'b1;
    uncross(book);
    random_books(20);
  endtask

  // Reset of one to three cycles while idle after a crossing result, which
  // the reset clears, then an uncross started in the first cycle after it
  task automatic reset_idle();
    book_t book;
    for (int round = 0; round < 12; round++) begin
      book = empty_book($sformatf("crossing before idle reset %0d", round), 125);
      book.bid[130]   = 5;
      book.offer[120] = 3;
      uncross(book);
      while (busy) @(negedge clk);
      repeat ($urandom_range(6)) @(negedge clk);
      rst_n = 1'b0;
      repeat ((round % 3) + 1) @(negedge clk);
      if (crossed !== 1'b0 || price_level !== '0 || volume !== '0 || imbalance !== '0 ||
          surplus_side !== 1'b0) begin
        errors++;
        handshake_errors++;
        $display("ERROR: result fields not cleared by the reset of round %0d", round);
      end
      rst_n = 1'b1;
      book = random_book(round % 8, round);
      book.name = $sformatf("first cycle after idle reset %0d", round);
      uncross(book);
    end
    random_books(5);
  endtask

  // ==========================================================================
  // Main
  // ==========================================================================
  initial begin
    automatic string test = "random";
    automatic int count = 2000;
    void'($value$plusargs("TEST=%s", test));
    void'($value$plusargs("COUNT=%d", count));
    void'($value$plusargs("GAP_PERCENT=%d", gap_percent));
    idle_inputs();
    quad_side  = 1'b0;
    quad_index = '0;
    quad_total = '0;
    ref_level  = '0;
    repeat (4) @(negedge clk);
    rst_n = 1'b1;
    @(negedge clk);

    case (test)
      "directed": directed();
      "random":   random_books(count);
      "reset":    reset_mid();
      "reset_idle": reset_idle();
      default: begin
        errors++;
        $display("ERROR: unknown test %s", test);
      end
    endcase

    $display(
        "auction %s: %0d uncrosses, no cross %0d, decided by volume %0d, imbalance %0d, reference %0d, lower price %0d",
        test, checked, no_cross_count, rule_count[1], rule_count[2], rule_count[3], rule_count[4]);
    $display("auction %s: level 0 %0d, level 255 %0d, reference outside %0d, offer surplus %0d, volume past 2^33 %0d",
             test, edge_count[0], edge_count[1], outside_count, surplus_count[1], wide_count);
    $display("auction %s: longest uncross without idle cycles %0d cycles", test, longest);
    $display("auction %s: %0d wrong results, %0d handshake errors, %0d latency errors", test, value_errors,
             handshake_errors, latency_errors);
    if (checked == 0) begin
      errors++;
      $display("ERROR: no uncross checked");
    end
    if (errors == 0) $display("TEST PASSED");
    else $error("TEST FAILED: %0d errors", errors);
    $finish;
  end

endmodule
