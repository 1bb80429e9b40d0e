// ============================================================================
// tb_sweep_implied_tests.svh : implied fill cases with hand-worked events
// ============================================================================

// Levels of S are spread prices plus 128, so with F and K at levels lf and
// lk the implied S ask is lf - lk + 128 when F is an ask and K a bid.

// Three reports a fill leave the lane one a cycle, and the level events of
// kept source levels wait for the end of the run
localparam int STEADY_CYCLES = 3;

// ============================================================================
// One fill that empties the back leg
// ============================================================================

task automatic test_single();
  free_entry_t front;
  free_entry_t back;
  free_entry_t none  [$];
  reset_dut();
  rest(FRONT, SIDE_SELL, 50, 10, REST_FIRM, 0, front);
  rest(BACK, SIDE_BUY, 40, 6, REST_FIRM, 0, back);
  run_sweep(SPREAD, SIDE_BUY, 140, 8);
  expect_aggressor(SPREAD, SIDE_BUY, 6, 2, 138);
  expect_source(FRONT, SIDE_SELL, front, 6, 4, 50);
  expect_source(BACK, SIDE_BUY, back, 6, 0, 40);
  expect_level(BACK, SIDE_BUY, 40, 0);
  expect_level(FRONT, SIDE_SELL, 50, 4);
  compare("single");
  check_value("single remaining", result_remaining, 2);
  check_value("single stopped", result_stopped, 0);
  none.push_back(back);
  check_freed("single", none);
  check_level("single front", FRONT, SIDE_SELL, 50, 4, 0, front, front);
  check_order("single front order", front, 4, 4);
  check_best("single back", BACK, SIDE_BUY, 0, 0);
  check_best("single front", FRONT, SIDE_SELL, 1, 50);
  $display("first implied event %0d cycles after the start", first_implied());
endtask

// ============================================================================
// Heads taken in turn, then new best levels of both legs
// ============================================================================

task automatic test_steady();
  free_entry_t front[4];
  free_entry_t back [2];
  free_entry_t frees[$];
  reset_dut();
  rest(FRONT, SIDE_SELL, 50, 5, REST_FIRM, 0, front[0]);
  rest(FRONT, SIDE_SELL, 50, 5, REST_FIRM, 0, front[1]);
  rest(FRONT, SIDE_SELL, 50, 5, REST_FIRM, 0, front[2]);
  rest(FRONT, SIDE_SELL, 52, 20, REST_FIRM, 0, front[3]);
  rest(BACK, SIDE_BUY, 40, 12, REST_FIRM, 0, back[0]);
  rest(BACK, SIDE_BUY, 38, 10, REST_FIRM, 0, back[1]);
  run_sweep(SPREAD, SIDE_BUY, 142, 30);

  // At 138: 5 + 5 + 2, the back head leaves first at the third
  expect_aggressor(SPREAD, SIDE_BUY, 5, 25, 138);
  expect_source(FRONT, SIDE_SELL, front[0], 5, 0, 50);
  expect_source(BACK, SIDE_BUY, back[0], 5, 7, 40);
  expect_aggressor(SPREAD, SIDE_BUY, 5, 20, 138);
  expect_source(FRONT, SIDE_SELL, front[1], 5, 0, 50);
  expect_source(BACK, SIDE_BUY, back[0], 5, 2, 40);
  expect_aggressor(SPREAD, SIDE_BUY, 2, 18, 138);
  expect_source(FRONT, SIDE_SELL, front[2], 2, 3, 50);
  expect_source(BACK, SIDE_BUY, back[0], 2, 0, 40);
  expect_level(BACK, SIDE_BUY, 40, 0);

  // At 140 with K bid 38, the front head kept from the last fill
  expect_aggressor(SPREAD, SIDE_BUY, 3, 15, 140);
  expect_source(FRONT, SIDE_SELL, front[2], 3, 0, 50);
  expect_source(BACK, SIDE_BUY, back[1], 3, 7, 38);
  expect_level(FRONT, SIDE_SELL, 50, 0);

  // At 142 with F ask 52. The back leg empties and ends the run, which
  // reports the front level left over.
  expect_aggressor(SPREAD, SIDE_BUY, 7, 8, 142);
  expect_source(FRONT, SIDE_SELL, front[3], 7, 13, 52);
  expect_source(BACK, SIDE_BUY, back[1], 7, 0, 38);
  expect_level(BACK, SIDE_BUY, 38, 0);
  expect_level(FRONT, SIDE_SELL, 52, 13);
  compare("steady");
  check_value("steady remaining", result_remaining, 8);
  frees.push_back(front[0]);
  frees.push_back(front[1]);
  frees.push_back(back[0]);
  frees.push_back(front[2]);
  frees.push_back(back[1]);
  check_freed("steady", frees);
  check_best("steady back", BACK, SIDE_BUY, 0, 0);
  check_best("steady front", FRONT, SIDE_SELL, 1, 52);
  check_level("steady front 52", FRONT, SIDE_SELL, 52, 13, 0, front[3], front[3]);
  check_order("steady front 52 order", front[3], 13, 13);
  if (observed.size() == 19) begin
    $display("implied fill to fill, same levels: %0d and %0d cycles", aggressor_gap(0, 1),
             aggressor_gap(1, 2));
    $display("implied fill to fill, source B level emptied: %0d cycles, source A: %0d",
             aggressor_gap(2, 3), aggressor_gap(3, 4));
    $display("first implied event %0d cycles after the start", first_implied());
    if (go_percent == 100) begin
      check_value("steady fill interval", aggressor_gap(0, 1), STEADY_CYCLES);
      check_value("steady fill interval", aggressor_gap(1, 2), STEADY_CYCLES);
    end
  end
endtask

// Both heads used up whole at every fill, the next two heads read behind
task automatic test_both_heads();
  free_entry_t front[4];
  free_entry_t back [4];
  reset_dut();
  foreach (front[i]) rest(FRONT, SIDE_SELL, 50, 3, REST_FIRM, 0, front[i]);
  foreach (back[i]) rest(BACK, SIDE_BUY, 40, 3, REST_FIRM, 0, back[i]);
  run_sweep(SPREAD, SIDE_BUY, 138, 12);
  foreach (front[i]) begin
    expect_aggressor(SPREAD, SIDE_BUY, 3, 9 - 3 * i, 138);
    expect_source(FRONT, SIDE_SELL, front[i], 3, 0, 50);
    expect_source(BACK, SIDE_BUY, back[i], 3, 0, 40);
  end
  expect_level(FRONT, SIDE_SELL, 50, 0);
  expect_level(BACK, SIDE_BUY, 40, 0);
  compare("both heads");
  check_value("both heads remaining", result_remaining, 0);
  if (observed.size() == 14) begin
    $display("implied fill to fill, both heads used up: %0d cycles", aggressor_gap(0, 1));
    if (go_percent == 100) begin
      for (int i = 0; i < 3; i++) begin
        check_value("both heads fill interval", aggressor_gap(i, i + 1), STEADY_CYCLES);
      end
    end
  end
endtask

// Both source levels emptied by each fill, reported at once
task automatic test_both_emptied();
  free_entry_t front[2];
  free_entry_t back [2];
  reset_dut();
  rest(FRONT, SIDE_SELL, 50, 5, REST_FIRM, 0, front[0]);
  rest(FRONT, SIDE_SELL, 52, 5, REST_FIRM, 0, front[1]);
  rest(BACK, SIDE_BUY, 40, 5, REST_FIRM, 0, back[0]);
  rest(BACK, SIDE_BUY, 38, 5, REST_FIRM, 0, back[1]);
  run_sweep(SPREAD, SIDE_BUY, 145, 12);
  expect_aggressor(SPREAD, SIDE_BUY, 5, 7, 138);
  expect_source(FRONT, SIDE_SELL, front[0], 5, 0, 50);
  expect_source(BACK, SIDE_BUY, back[0], 5, 0, 40);
  expect_level(FRONT, SIDE_SELL, 50, 0);
  expect_level(BACK, SIDE_BUY, 40, 0);
  expect_aggressor(SPREAD, SIDE_BUY, 5, 2, 142);
  expect_source(FRONT, SIDE_SELL, front[1], 5, 0, 52);
  expect_source(BACK, SIDE_BUY, back[1], 5, 0, 38);
  expect_level(FRONT, SIDE_SELL, 52, 0);
  expect_level(BACK, SIDE_BUY, 38, 0);
  compare("both emptied");
  check_value("both emptied remaining", result_remaining, 2);
  check_best("both emptied front", FRONT, SIDE_SELL, 0, 0);
  check_best("both emptied back", BACK, SIDE_BUY, 0, 0);
  if (observed.size() == 10) begin
    $display("implied fill to fill, both levels emptied: %0d cycles", aggressor_gap(0, 1));
  end
endtask

// ============================================================================
// Real and implied levels in price order, real first at equal price
// ============================================================================

task automatic test_mixed();
  free_entry_t real_order[3];
  free_entry_t front;
  free_entry_t back;
  reset_dut();
  rest(SPREAD, SIDE_SELL, 137, 4, REST_FIRM, 0, real_order[0]);
  rest(SPREAD, SIDE_SELL, 138, 4, REST_FIRM, 0, real_order[1]);
  rest(SPREAD, SIDE_SELL, 139, 4, REST_FIRM, 0, real_order[2]);
  rest(FRONT, SIDE_SELL, 50, 3, REST_FIRM, 0, front);
  rest(BACK, SIDE_BUY, 40, 100, REST_FIRM, 0, back);
  run_sweep(SPREAD, SIDE_BUY, 139, 20);
  expect_fill(SPREAD, SIDE_BUY, real_order[0], 4, 16, 137, 0);
  expect_level(SPREAD, SIDE_SELL, 137, 0);
  expect_fill(SPREAD, SIDE_BUY, real_order[1], 4, 12, 138, 0);
  expect_level(SPREAD, SIDE_SELL, 138, 0);
  expect_aggressor(SPREAD, SIDE_BUY, 3, 9, 138);
  expect_source(FRONT, SIDE_SELL, front, 3, 0, 50);
  expect_source(BACK, SIDE_BUY, back, 3, 97, 40);
  expect_level(FRONT, SIDE_SELL, 50, 0);
  expect_level(BACK, SIDE_BUY, 40, 97);
  expect_fill(SPREAD, SIDE_BUY, real_order[2], 4, 5, 139, 0);
  expect_level(SPREAD, SIDE_SELL, 139, 0);
  compare("mixed");
  if (observed.size() == 11) begin
    $display(
        "real fill to the implied fill after its level: %0d cycles, back to the real level: %0d",
        observed_cycle[4] - observed_cycle[2], observed_cycle[9] - observed_cycle[4]);
  end
  check_value("mixed remaining", result_remaining, 5);
  check_best("mixed spread", SPREAD, SIDE_SELL, 0, 0);
  check_best("mixed front", FRONT, SIDE_SELL, 0, 0);
  check_level("mixed back", BACK, SIDE_BUY, 40, 97, 0, back, back);
endtask

// Implied price better than the first real level: implied first, then the
// held level
task automatic test_implied_first();
  free_entry_t real_order;
  free_entry_t front;
  free_entry_t back;
  reset_dut();
  rest(SPREAD, SIDE_SELL, 139, 4, REST_FIRM, 0, real_order);
  rest(FRONT, SIDE_SELL, 50, 2, REST_FIRM, 0, front);
  rest(BACK, SIDE_BUY, 40, 100, REST_FIRM, 0, back);
  run_sweep(SPREAD, SIDE_BUY, 139, 5);
  expect_aggressor(SPREAD, SIDE_BUY, 2, 3, 138);
  expect_source(FRONT, SIDE_SELL, front, 2, 0, 50);
  expect_source(BACK, SIDE_BUY, back, 2, 98, 40);
  expect_level(FRONT, SIDE_SELL, 50, 0);
  expect_level(BACK, SIDE_BUY, 40, 98);
  expect_fill(SPREAD, SIDE_BUY, real_order, 3, 0, 139, 1);
  expect_level(SPREAD, SIDE_SELL, 139, 1);
  compare("implied first");
  $display("first implied event %0d cycles after the start, ahead of the first real level",
           first_implied());
  check_value("implied first remaining", result_remaining, 0);
  check_level("implied first real", SPREAD, SIDE_SELL, 139, 1, 0, real_order, real_order);
  check_order("implied first real order", real_order, 1, 1);
endtask

// The implied price falls back to the price of the held real level during a
// run, and the real level goes first
task automatic test_equal_later();
  free_entry_t real_order;
  free_entry_t front[2];
  free_entry_t back;
  reset_dut();
  rest(SPREAD, SIDE_SELL, 138, 4, REST_FIRM, 0, real_order);
  rest(FRONT, SIDE_SELL, 49, 2, REST_FIRM, 0, front[0]);
  rest(FRONT, SIDE_SELL, 50, 5, REST_FIRM, 0, front[1]);
  rest(BACK, SIDE_BUY, 40, 100, REST_FIRM, 0, back);
  run_sweep(SPREAD, SIDE_BUY, 138, 10);
  expect_aggressor(SPREAD, SIDE_BUY, 2, 8, 137);
  expect_source(FRONT, SIDE_SELL, front[0], 2, 0, 49);
  expect_source(BACK, SIDE_BUY, back, 2, 98, 40);
  expect_level(FRONT, SIDE_SELL, 49, 0);
  expect_level(BACK, SIDE_BUY, 40, 98);
  expect_fill(SPREAD, SIDE_BUY, real_order, 4, 4, 138, 0);
  expect_level(SPREAD, SIDE_SELL, 138, 0);
  expect_aggressor(SPREAD, SIDE_BUY, 4, 0, 138);
  expect_source(FRONT, SIDE_SELL, front[1], 4, 1, 50);
  expect_source(BACK, SIDE_BUY, back, 4, 94, 40);
  expect_level(FRONT, SIDE_SELL, 50, 1);
  expect_level(BACK, SIDE_BUY, 40, 94);
  compare("equal later");
  check_value("equal later remaining", result_remaining, 0);
endtask

// A source level emptied by the command before, in the cycle ahead of the
// start: the candidate of the start cycle still names it
task automatic test_late_change();
  free_entry_t front[2];
  free_entry_t back;
  reset_dut();
  rest(FRONT, SIDE_SELL, 50, 3, REST_FIRM, 0, front[0]);
  rest(FRONT, SIDE_SELL, 52, 6, REST_FIRM, 0, front[1]);
  rest(BACK, SIDE_BUY, 40, 10, REST_FIRM, 0, back);
  queue[FRONT][SIDE_SELL][50].delete();
  run_sweep(SPREAD, SIDE_BUY, 140, 4, STP_NONE, 0, FRONT, SIDE_SELL, 50, 52);
  expect_aggressor(SPREAD, SIDE_BUY, 4, 0, 140);
  expect_source(FRONT, SIDE_SELL, front[1], 4, 2, 52);
  expect_source(BACK, SIDE_BUY, back, 4, 6, 40);
  expect_level(FRONT, SIDE_SELL, 52, 2);
  expect_level(BACK, SIDE_BUY, 40, 6);
  compare("late change");
  check_value("late change remaining", result_remaining, 0);
endtask

// Implied price beyond the limit: nothing implied
task automatic test_limit();
  free_entry_t front;
  free_entry_t back;
  reset_dut();
  rest(FRONT, SIDE_SELL, 50, 3, REST_FIRM, 0, front);
  rest(BACK, SIDE_BUY, 40, 3, REST_FIRM, 0, back);
  run_sweep(SPREAD, SIDE_BUY, 137, 5);
  compare("limit");
  check_value("limit remaining", result_remaining, 5);
  check_level("limit front", FRONT, SIDE_SELL, 50, 3, 0, front, front);
endtask

// ============================================================================
// Self-trade prevention on the source heads
// ============================================================================

task automatic test_stp();
  free_entry_t front[2];
  free_entry_t back [2];
  free_entry_t frees[$];

  // Cancel-resting on source A, then a fill against the next head
  reset_dut();
  rest(FRONT, SIDE_SELL, 50, 5, AGG_FIRM, 0, front[0]);
  rest(FRONT, SIDE_SELL, 50, 5, REST_FIRM, 0, front[1]);
  rest(BACK, SIDE_BUY, 40, 10, REST_FIRM, 0, back[0]);
  run_sweep(SPREAD, SIDE_BUY, 140, 4, STP_RESTING);
  expect_cancel(FRONT, SIDE_SELL, front[0], 5);
  expect_aggressor(SPREAD, SIDE_BUY, 4, 0, 138);
  expect_source(FRONT, SIDE_SELL, front[1], 4, 1, 50);
  expect_source(BACK, SIDE_BUY, back[0], 4, 6, 40);
  expect_level(FRONT, SIDE_SELL, 50, 1);
  expect_level(BACK, SIDE_BUY, 40, 6);
  compare("stp resting");
  check_value("stp resting remaining", result_remaining, 0);
  frees.push_back(front[0]);
  check_freed("stp resting", frees);
  check_level("stp resting front", FRONT, SIDE_SELL, 50, 1, 0, front[1], front[1]);

  // Cancel-both on source B stops after the cancel
  reset_dut();
  rest(FRONT, SIDE_SELL, 50, 5, REST_FIRM, 0, front[0]);
  rest(BACK, SIDE_BUY, 40, 3, AGG_FIRM, 0, back[0]);
  rest(BACK, SIDE_BUY, 40, 4, REST_FIRM, 0, back[1]);
  run_sweep(SPREAD, SIDE_BUY, 140, 4, STP_BOTH);
  expect_cancel(BACK, SIDE_BUY, back[0], 3);
  expect_level(BACK, SIDE_BUY, 40, 4);
  compare("stp both");
  check_value("stp both remaining", result_remaining, 4);
  check_value("stp both stopped", result_stopped, 1);
  check_level("stp both back", BACK, SIDE_BUY, 40, 4, 0, back[1], back[1]);

  // Cancel-aggressor stops before the fill
  reset_dut();
  rest(FRONT, SIDE_SELL, 50, 5, AGG_FIRM, 0, front[0]);
  rest(BACK, SIDE_BUY, 40, 3, REST_FIRM, 0, back[0]);
  run_sweep(SPREAD, SIDE_BUY, 140, 4, STP_AGGRESSOR);
  compare("stp aggressor");
  check_value("stp aggressor remaining", result_remaining, 4);
  check_value("stp aggressor stopped", result_stopped, 1);
  check_level("stp aggressor front", FRONT, SIDE_SELL, 50, 5, 0, front[0], front[0]);

  // Both heads of the same firm, source A empties its side
  reset_dut();
  rest(FRONT, SIDE_SELL, 50, 5, AGG_FIRM, 0, front[0]);
  rest(BACK, SIDE_BUY, 40, 3, AGG_FIRM, 0, back[0]);
  rest(BACK, SIDE_BUY, 40, 4, REST_FIRM, 0, back[1]);
  run_sweep(SPREAD, SIDE_BUY, 140, 4, STP_RESTING);
  expect_cancel(FRONT, SIDE_SELL, front[0], 5);
  expect_level(FRONT, SIDE_SELL, 50, 0);
  expect_cancel(BACK, SIDE_BUY, back[0], 3);
  expect_level(BACK, SIDE_BUY, 40, 4);
  compare("stp two heads");
  check_value("stp two heads remaining", result_remaining, 4);
  check_value("stp two heads stopped", result_stopped, 0);
  check_best("stp two heads front", FRONT, SIDE_SELL, 0, 0);
  frees.delete();
  frees.push_back(front[0]);
  frees.push_back(back[0]);
  check_freed("stp two heads", frees);
endtask

// ============================================================================
// Icebergs at a source head
// ============================================================================

task automatic test_iceberg();
  free_entry_t front[2];
  free_entry_t back;

  // Shown part used up with another order behind: moved to the back
  reset_dut();
  rest(FRONT, SIDE_SELL, 50, 12, REST_FIRM, 4, front[0]);
  rest(FRONT, SIDE_SELL, 50, 5, REST_FIRM, 0, front[1]);
  rest(BACK, SIDE_BUY, 40, 100, REST_FIRM, 0, back);
  run_sweep(SPREAD, SIDE_BUY, 140, 10);
  expect_aggressor(SPREAD, SIDE_BUY, 4, 6, 138);
  expect_source(FRONT, SIDE_SELL, front[0], 4, 8, 50);
  expect_source(BACK, SIDE_BUY, back, 4, 96, 40);
  expect_aggressor(SPREAD, SIDE_BUY, 5, 1, 138);
  expect_source(FRONT, SIDE_SELL, front[1], 5, 0, 50);
  expect_source(BACK, SIDE_BUY, back, 5, 91, 40);
  expect_aggressor(SPREAD, SIDE_BUY, 1, 0, 138);
  expect_source(FRONT, SIDE_SELL, front[0], 1, 7, 50);
  expect_source(BACK, SIDE_BUY, back, 1, 90, 40);
  expect_level(FRONT, SIDE_SELL, 50, 3);
  expect_level(BACK, SIDE_BUY, 40, 90);
  compare("iceberg moved");
  if (observed.size() == 11) begin
    $display("implied fill to fill, iceberg moved behind one order: %0d cycles", aggressor_gap(0, 1
             ));
  end
  check_value("iceberg moved remaining", result_remaining, 0);
  check_level("iceberg moved front", FRONT, SIDE_SELL, 50, 3, 4, front[0], front[0]);
  check_order("iceberg moved order", front[0], 7, 3);

  // Alone at its level: shown again in place
  reset_dut();
  rest(FRONT, SIDE_SELL, 50, 10, REST_FIRM, 4, front[0]);
  rest(BACK, SIDE_BUY, 40, 100, REST_FIRM, 0, back);
  run_sweep(SPREAD, SIDE_BUY, 140, 6);
  expect_aggressor(SPREAD, SIDE_BUY, 4, 2, 138);
  expect_source(FRONT, SIDE_SELL, front[0], 4, 6, 50);
  expect_source(BACK, SIDE_BUY, back, 4, 96, 40);
  expect_aggressor(SPREAD, SIDE_BUY, 2, 0, 138);
  expect_source(FRONT, SIDE_SELL, front[0], 2, 4, 50);
  expect_source(BACK, SIDE_BUY, back, 2, 94, 40);
  expect_level(FRONT, SIDE_SELL, 50, 2);
  expect_level(BACK, SIDE_BUY, 40, 94);
  compare("iceberg alone");
  if (observed.size() == 8) begin
    $display("implied fill to fill, iceberg shown again alone: %0d cycles", aggressor_gap(0, 1));
  end
  check_level("iceberg alone front", FRONT, SIDE_SELL, 50, 2, 2, front[0], front[0]);
  check_order("iceberg alone order", front[0], 4, 2);
endtask

// ============================================================================
// Outright targets: the front leg sold into S bid plus K bid
// ============================================================================

task automatic test_outright();
  free_entry_t spread;
  free_entry_t front;
  free_entry_t back;
  free_entry_t real_order;
  reset_dut();
  // S bid at -28 and K bid at 1,060 imply an F bid at 1,032 (level 32)
  rest(SPREAD, SIDE_BUY, 100, 3, REST_FIRM, 0, spread);
  rest(BACK, SIDE_BUY, 60, 10, REST_FIRM, 0, back);
  rest(FRONT, SIDE_BUY, 31, 2, REST_FIRM, 0, real_order);
  run_sweep(FRONT, SIDE_SELL, 30, 6);
  expect_aggressor(FRONT, SIDE_SELL, 3, 3, 32);
  expect_source(SPREAD, SIDE_BUY, spread, 3, 0, 100);
  expect_source(BACK, SIDE_BUY, back, 3, 7, 60);
  expect_level(SPREAD, SIDE_BUY, 100, 0);
  expect_level(BACK, SIDE_BUY, 60, 7);
  expect_fill(FRONT, SIDE_SELL, real_order, 2, 1, 31, 0);
  expect_level(FRONT, SIDE_BUY, 31, 0);
  compare("outright");
  check_value("outright remaining", result_remaining, 1);

  // K ask implied from F ask and S bid: K ask = F ask - S bid
  reset_dut();
  rest(FRONT, SIDE_SELL, 70, 4, REST_FIRM, 0, front);
  rest(SPREAD, SIDE_BUY, 150, 9, REST_FIRM, 0, spread);
  run_sweep(BACK, SIDE_BUY, 60, 9);
  // 70 - 150 + 128 = 48
  expect_aggressor(BACK, SIDE_BUY, 4, 5, 48);
  expect_source(FRONT, SIDE_SELL, front, 4, 0, 70);
  expect_source(SPREAD, SIDE_BUY, spread, 4, 5, 150);
  expect_level(FRONT, SIDE_SELL, 70, 0);
  expect_level(SPREAD, SIDE_BUY, 150, 5);
  compare("back leg");
  check_value("back leg remaining", result_remaining, 5);
endtask

// An outright in no relation and an FOK see the real book only
task automatic test_unrelated();
  free_entry_t real_order;
  free_entry_t front;
  free_entry_t back;
  reset_dut();
  rest(OTHER, SIDE_SELL, 10, 5, REST_FIRM, 0, real_order);
  run_sweep(OTHER, SIDE_BUY, 12, 3);
  expect_fill(OTHER, SIDE_BUY, real_order, 3, 0, 10, 2);
  expect_level(OTHER, SIDE_SELL, 10, 2);
  compare("unrelated");
  reset_dut();
  rest(SPREAD, SIDE_SELL, 139, 4, REST_FIRM, 0, real_order);
  rest(FRONT, SIDE_SELL, 50, 3, REST_FIRM, 0, front);
  rest(BACK, SIDE_BUY, 40, 3, REST_FIRM, 0, back);
  run_sweep(SPREAD, SIDE_BUY, 139, 4, STP_NONE, 1);
  expect_fill(SPREAD, SIDE_BUY, real_order, 4, 0, 139, 0);
  expect_level(SPREAD, SIDE_SELL, 139, 0);
  compare("fok");
  check_value("fok remaining", result_remaining, 0);
endtask

// Both heads icebergs that move behind the next order, then shown again
// alone, which takes six record writes in one fill
task automatic test_two_icebergs();
  free_entry_t front[2];
  free_entry_t back [2];
  free_entry_t frees[$];
  reset_dut();
  rest(FRONT, SIDE_SELL, 50, 9, REST_FIRM, 3, front[0]);
  rest(FRONT, SIDE_SELL, 50, 2, REST_FIRM, 0, front[1]);
  rest(BACK, SIDE_BUY, 40, 8, REST_FIRM, 3, back[0]);
  rest(BACK, SIDE_BUY, 40, 5, REST_FIRM, 0, back[1]);
  run_sweep(SPREAD, SIDE_BUY, 140, 20);
  expect_aggressor(SPREAD, SIDE_BUY, 3, 17, 138);
  expect_source(FRONT, SIDE_SELL, front[0], 3, 6, 50);
  expect_source(BACK, SIDE_BUY, back[0], 3, 5, 40);
  expect_aggressor(SPREAD, SIDE_BUY, 2, 15, 138);
  expect_source(FRONT, SIDE_SELL, front[1], 2, 0, 50);
  expect_source(BACK, SIDE_BUY, back[1], 2, 3, 40);
  expect_aggressor(SPREAD, SIDE_BUY, 3, 12, 138);
  expect_source(FRONT, SIDE_SELL, front[0], 3, 3, 50);
  expect_source(BACK, SIDE_BUY, back[1], 3, 0, 40);
  expect_aggressor(SPREAD, SIDE_BUY, 3, 9, 138);
  expect_source(FRONT, SIDE_SELL, front[0], 3, 0, 50);
  expect_source(BACK, SIDE_BUY, back[0], 3, 2, 40);
  expect_level(FRONT, SIDE_SELL, 50, 0);
  expect_level(BACK, SIDE_BUY, 40, 2);
  compare("two icebergs");
  check_value("two icebergs remaining", result_remaining, 9);
  frees.push_back(front[1]);
  frees.push_back(back[1]);
  frees.push_back(front[0]);
  check_freed("two icebergs", frees);
  check_level("two icebergs back", BACK, SIDE_BUY, 40, 2, 0, back[0], back[0]);
  check_order("two icebergs back order", back[0], 2, 2);
  if (observed.size() == 14) begin
    $display("implied fill to fill, both heads moved: %0d cycles, one head shown again: %0d cycles",
             aggressor_gap(0, 1), aggressor_gap(2, 3));
  end
endtask

// A same-firm iceberg head is cancelled with its hidden part
task automatic test_stp_iceberg();
  free_entry_t front[2];
  free_entry_t back;
  reset_dut();
  rest(FRONT, SIDE_SELL, 50, 10, AGG_FIRM, 4, front[0]);
  rest(FRONT, SIDE_SELL, 50, 3, REST_FIRM, 0, front[1]);
  rest(BACK, SIDE_BUY, 40, 10, REST_FIRM, 0, back);
  run_sweep(SPREAD, SIDE_BUY, 140, 2, STP_RESTING);
  expect_cancel(FRONT, SIDE_SELL, front[0], 10);
  expect_aggressor(SPREAD, SIDE_BUY, 2, 0, 138);
  expect_source(FRONT, SIDE_SELL, front[1], 2, 1, 50);
  expect_source(BACK, SIDE_BUY, back, 2, 8, 40);
  expect_level(FRONT, SIDE_SELL, 50, 1);
  expect_level(BACK, SIDE_BUY, 40, 8);
  compare("stp iceberg");
  check_level("stp iceberg front", FRONT, SIDE_SELL, 50, 1, 0, front[1], front[1]);
endtask

// A sell of S into the implied bid, F bid less K ask
task automatic test_sell();
  free_entry_t front;
  free_entry_t back;
  reset_dut();
  rest(FRONT, SIDE_BUY, 60, 4, REST_FIRM, 0, front);
  rest(BACK, SIDE_SELL, 70, 9, REST_FIRM, 0, back);
  run_sweep(SPREAD, SIDE_SELL, 110, 10);
  // 60 - 70 + 128 = 118, a spread price of -10
  expect_aggressor(SPREAD, SIDE_SELL, 4, 6, 118);
  expect_source(FRONT, SIDE_BUY, front, 4, 0, 60);
  expect_source(BACK, SIDE_SELL, back, 4, 5, 70);
  expect_level(FRONT, SIDE_BUY, 60, 0);
  expect_level(BACK, SIDE_SELL, 70, 5);
  compare("sell");
  check_value("sell remaining", result_remaining, 6);
endtask

// Aggressor and both heads used up by one fill
task automatic test_tie();
  free_entry_t front;
  free_entry_t back  [2];
  free_entry_t frees [$];
  reset_dut();
  rest(FRONT, SIDE_SELL, 50, 5, REST_FIRM, 0, front);
  rest(BACK, SIDE_BUY, 40, 5, REST_FIRM, 0, back[0]);
  rest(BACK, SIDE_BUY, 40, 4, REST_FIRM, 0, back[1]);
  run_sweep(SPREAD, SIDE_BUY, 140, 5);
  expect_aggressor(SPREAD, SIDE_BUY, 5, 0, 138);
  expect_source(FRONT, SIDE_SELL, front, 5, 0, 50);
  expect_source(BACK, SIDE_BUY, back[0], 5, 0, 40);
  expect_level(FRONT, SIDE_SELL, 50, 0);
  expect_level(BACK, SIDE_BUY, 40, 4);
  compare("tie");
  check_value("tie remaining", result_remaining, 0);
  frees.push_back(front);
  frees.push_back(back[0]);
  check_freed("tie", frees);
  check_best("tie front", FRONT, SIDE_SELL, 0, 0);
  check_level("tie back", BACK, SIDE_BUY, 40, 4, 0, back[1], back[1]);
endtask

// Twelve fills at unchanged levels, every one STEADY_CYCLES apart
task automatic test_long();
  free_entry_t front[12];
  free_entry_t back;
  reset_dut();
  foreach (front[i]) rest(FRONT, SIDE_SELL, 50, 2, REST_FIRM, 0, front[i]);
  rest(BACK, SIDE_BUY, 40, 100, REST_FIRM, 0, back);
  run_sweep(SPREAD, SIDE_BUY, 140, 30);
  foreach (front[i]) begin
    expect_aggressor(SPREAD, SIDE_BUY, 2, 28 - 2 * i, 138);
    expect_source(FRONT, SIDE_SELL, front[i], 2, 0, 50);
    expect_source(BACK, SIDE_BUY, back, 2, 98 - 2 * i, 40);
  end
  expect_level(FRONT, SIDE_SELL, 50, 0);
  expect_level(BACK, SIDE_BUY, 40, 76);
  compare("long");
  check_value("long remaining", result_remaining, 6);
  if (go_percent == 100 && observed.size() == 38) begin
    for (int i = 0; i < 11; i++) begin
      check_value("long fill interval", aggressor_gap(i, i + 1), STEADY_CYCLES);
    end
  end
endtask

// ============================================================================
// An outright in two relations: the candidate moves between them
// ============================================================================

// F asks implied by S ask plus K ask (front of S) and by G ask less T bid
// (back of T). The new best level of an emptied source is read ahead, and
// dropped when the other relation takes over.
task automatic test_two_relations();
  free_entry_t spread_two[2];
  free_entry_t front_two;
  free_entry_t spread[2];
  free_entry_t back;
  reset_dut();
  rest(FRONT_TWO, SIDE_SELL, 80, 10, REST_FIRM, 0, front_two);
  rest(SPREAD_TWO, SIDE_BUY, 180, 4, REST_FIRM, 0, spread_two[0]);
  rest(SPREAD_TWO, SIDE_BUY, 170, 4, REST_FIRM, 0, spread_two[1]);
  rest(SPREAD, SIDE_SELL, 100, 3, REST_FIRM, 0, spread[0]);
  rest(SPREAD, SIDE_SELL, 101, 5, REST_FIRM, 0, spread[1]);
  rest(BACK, SIDE_SELL, 60, 10, REST_FIRM, 0, back);
  run_sweep(FRONT, SIDE_BUY, 33, 20);
  // T: 80 - 180 + 128 = 28 against S: 100 + 60 - 128 = 32
  expect_aggressor(FRONT, SIDE_BUY, 4, 16, 28);
  expect_source(FRONT_TWO, SIDE_SELL, front_two, 4, 6, 80);
  expect_source(SPREAD_TWO, SIDE_BUY, spread_two[0], 4, 0, 180);
  expect_level(SPREAD_TWO, SIDE_BUY, 180, 0);
  // T at 38 is now behind S at 32
  expect_aggressor(FRONT, SIDE_BUY, 3, 13, 32);
  expect_source(SPREAD, SIDE_SELL, spread[0], 3, 0, 100);
  expect_source(BACK, SIDE_SELL, back, 3, 7, 60);
  expect_level(SPREAD, SIDE_SELL, 100, 0);
  // S at 33, then S asks run out and T at 38 is beyond the limit. The run
  // ends with the kept levels of S, the lower spread number, then of T.
  expect_aggressor(FRONT, SIDE_BUY, 5, 8, 33);
  expect_source(SPREAD, SIDE_SELL, spread[1], 5, 0, 101);
  expect_source(BACK, SIDE_SELL, back, 5, 2, 60);
  expect_level(SPREAD, SIDE_SELL, 101, 0);
  expect_level(BACK, SIDE_SELL, 60, 2);
  expect_level(FRONT_TWO, SIDE_SELL, 80, 6);
  compare("two relations");
  check_value("two relations remaining", result_remaining, 8);
  check_best("two relations second", SPREAD_TWO, SIDE_BUY, 1, 170);
  check_best("two relations spread", SPREAD, SIDE_SELL, 0, 0);
  check_level("two relations front_two", FRONT_TWO, SIDE_SELL, 80, 6, 0, front_two, front_two);
  check_level("two relations second", SPREAD_TWO, SIDE_BUY, 170, 4, 0, spread_two[1],
              spread_two[1]);

  // Equal prices: the spread with the lower number goes first
  reset_dut();
  rest(FRONT_TWO, SIDE_SELL, 80, 10, REST_FIRM, 0, front_two);
  rest(SPREAD_TWO, SIDE_BUY, 176, 2, REST_FIRM, 0, spread_two[0]);
  rest(SPREAD, SIDE_SELL, 100, 3, REST_FIRM, 0, spread[0]);
  rest(BACK, SIDE_SELL, 60, 10, REST_FIRM, 0, back);
  run_sweep(FRONT, SIDE_BUY, 32, 4);
  // Both at 32
  expect_aggressor(FRONT, SIDE_BUY, 3, 1, 32);
  expect_source(SPREAD, SIDE_SELL, spread[0], 3, 0, 100);
  expect_source(BACK, SIDE_SELL, back, 3, 7, 60);
  expect_level(SPREAD, SIDE_SELL, 100, 0);
  expect_aggressor(FRONT, SIDE_BUY, 1, 0, 32);
  expect_source(FRONT_TWO, SIDE_SELL, front_two, 1, 9, 80);
  expect_source(SPREAD_TWO, SIDE_BUY, spread_two[0], 1, 1, 176);
  expect_level(BACK, SIDE_SELL, 60, 7);
  expect_level(FRONT_TWO, SIDE_SELL, 80, 9);
  expect_level(SPREAD_TWO, SIDE_BUY, 176, 1);
  compare("equal relations");
  check_value("equal relations remaining", result_remaining, 0);
endtask

// ============================================================================
// Random books against the reference sweep
// ============================================================================

function automatic int random_level(int instr, bit side);
  bit spread = (instr == SPREAD) || (instr == SPREAD_TWO);
  if (spread) return (side == SIDE_BUY) ? $urandom_range(124, 110) : $urandom_range(139, 125);
  return (side == SIDE_BUY) ? $urandom_range(49, 40) : $urandom_range(59, 50);
endfunction

task automatic test_random();
  int count = 150;
  int implied_fills = 0;
  int real_fills = 0;
  int cancels = 0;
  int stops = 0;
  int books[6] = '{SPREAD, FRONT, BACK, SPREAD_TWO, FRONT_TWO, OTHER};
  void'($value$plusargs("SCENARIOS=%d", count));
  for (int n = 0; n < count; n++) begin
    int instr;
    bit side;
    int limit;
    int qty;
    int stp;
    int remaining;
    bit stopped;
    free_entry_t order;
    string name;
    reset_dut();
    foreach (books[b]) begin
      for (int book_side = 0; book_side < 2; book_side++) begin
        repeat ($urandom_range(
            2
        )) begin
          int level = random_level(books[b], book_side);
          repeat ($urandom_range(
              2, 1
          )) begin
            int size = $urandom_range(9, 1);
            int display = ($urandom_range(3) == 0) ? $urandom_range(3, 1) : 0;
            int firm = ($urandom_range(6) == 0) ? AGG_FIRM : REST_FIRM;
            rest(books[b], book_side, level, size, firm, display, order);
          end
        end
      end
    end
    instr = books[$urandom_range(5)];
    side  = $urandom_range(1);
    limit = random_level(instr, !side) + (side == SIDE_BUY ? 1 : -1) * int'($urandom_range(12));
    qty   = $urandom_range(30, 1);
    stp   = ($urandom_range(1) == 0) ? STP_NONE : $urandom_range(3, 1);
    name  = $sformatf("random %0d", n);
    run_sweep(instr, side, limit, qty, stp);
    model_sweep(instr, side, limit, qty, stp, remaining, stopped);
    compare(name);
    check_value({name, " remaining"}, result_remaining, remaining);
    check_value({name, " stopped"}, result_stopped, stopped);
    check_books(name);
    foreach (expected[i]) begin
      if (expected[i].kind == EVT_IMPLIED && expected[i].aggressor) implied_fills++;
      if (expected[i].kind == EVT_FILL) real_fills++;
      if (expected[i].kind == EVT_CANCELLED) cancels++;
    end
    stops += stopped;
    if (errors > 20) break;
  end
  $display("random: %0d sweeps, %0d implied fills, %0d real fills, %0d STP cancels, %0d stops",
           count, implied_fills, real_fills, cancels, stops);
endtask

task automatic run_tests();
  test_single();
  test_steady();
  test_both_heads();
  test_both_emptied();
  test_mixed();
  test_implied_first();
  test_equal_later();
  test_late_change();
  test_limit();
  test_stp();
  test_iceberg();
  test_outright();
  test_unrelated();
  test_two_icebergs();
  test_stp_iceberg();
  test_sell();
  test_tie();
  test_long();
  test_two_relations();
  test_random();
endtask
