// ============================================================================
// tb_lane_tests.svh : directed, random and performance tests of the lane
// ============================================================================

// ==========================================================================
// Directed cases
// ==========================================================================

// Expect the last event seen to be of this kind and reason
function automatic void expect_last(evt_kind_e kind, int unsigned reason, string what);
  if (observed.size() == 0 || observed[$].kind != kind || observed[$].reason != reason) begin
    $error("%s: last event is not kind %0d reason %0d", what, kind, reason);
    errors++;
  end
endfunction

function automatic order_id_t last_ack();
  for (int i = observed.size() - 1; i >= 0; i--) begin
    if (observed[i].kind == EVT_ACK) return observed[i].order_id;
  end
  return '0;
endfunction

task automatic test_basic();
  // Resting orders on both sides, three at one bid level
  run(add_cmd(0, SIDE_BUY, 100, 10, 1, 1));
  run(add_cmd(0, SIDE_BUY, 100, 20, 2, 1));
  run(add_cmd(0, SIDE_BUY, 100, 30, 3, 2));
  run(add_cmd(0, SIDE_BUY, 99, 5, 1, 1));
  run(add_cmd(0, SIDE_SELL, 110, 7, 4, 3));
  run(add_cmd(0, SIDE_SELL, 111, 8, 4, 3));

  // Cancel middle, then head, then tail
  run(cancel_cmd(id_of(1, 0), 2, 1));
  run(cancel_cmd(id_of(0, 0), 1, 1));
  run(add_cmd(0, SIDE_BUY, 100, 11, 1, 1));
  run(add_cmd(0, SIDE_BUY, 100, 12, 1, 1));
  run(cancel_cmd(id_of(7, 0), 1, 1));

  // Not owner, firm privilege, stale generation, transient
  run(cancel_cmd(id_of(6, 0), 3, 9));
  expect_last(EVT_REJECT, RSN_NOT_OWNER, "not owner");
  run(cancel_cmd(id_of(6, 0), 3, 1, 1));
  run(cancel_cmd(id_of(6, 1), 1, 1));
  expect_last(EVT_REJECT, RSN_UNKNOWN_ORDER, "stale generation");

  // Crossing sell through two bid levels, remainder rests
  run(add_cmd(0, SIDE_SELL, 99, 40, 5, 4));

  // IOC buy through the asks, remainder cancelled
  run(add_cmd(0, SIDE_BUY, 120, 100, 6, 4, TIF_IOC));
  expect_last(EVT_CANCELLED, CXL_IOC, "IOC remainder");

  // Market orders at the band edge
  run(add_cmd(1, SIDE_SELL, 10, 5, 1, 1));
  run(add_cmd(1, SIDE_SELL, 12, 5, 2, 2));
  run(add_cmd(1, SIDE_BUY, 0, 7, 3, 3, TIF_IOC, 0, STP_NONE, 0, 1));
  run(add_cmd(1, SIDE_BUY, 0, 7, 3, 3, TIF_REST, 0, STP_NONE, 0, 1));
  run(add_cmd(1, SIDE_SELL, 0, 2, 3, 3, TIF_IOC, 0, STP_NONE, 0, 1));

  // A resting add that fills completely frees its slot
  run(add_cmd(2, SIDE_BUY, 50, 10, 1, 1));
  run(add_cmd(2, SIDE_SELL, 50, 10, 2, 2));
  run(add_cmd(2, SIDE_SELL, 50, 3, 2, 2));

  // Call phase: no matching, the book may cross
  begin
    lane_cmd_t c = add_cmd(3, SIDE_BUY, 60, 5, 1, 1);
    c.match = 1'b0;
    run(c);
    c = add_cmd(3, SIDE_SELL, 50, 5, 2, 2);
    c.match = 1'b0;
    run(c);
  end

  // Commands answered with the end mark only
  begin
    lane_cmd_t c = blank_cmd();
    c.op = CMD_END;
    run(c);
    c.op   = CMD_UNCROSS;
    c.last = 1'b0;
    send(c);
    c.op   = CMD_END;
    c.last = 1'b1;
    run(c);
  end
endtask

task automatic test_reuse();
  order_id_t filled;

  // Slot reuse, then a stale cancel of the first user
  run(add_cmd(0, SIDE_BUY, 100, 10, 1, 1));
  run(cancel_cmd(id_of(0, 0), 1, 1));
  for (int i = 1; i < SLOTS; i++) run(add_cmd(0, SIDE_BUY, 50 + i % 20, 1, 1, 1));
  run(add_cmd(0, SIDE_BUY, 90, 10, 1, 1));
  if (observed[$-1].order_id != id_of(0, 1)) begin
    $error("reused slot has ID %h, expected %h", observed[$-1].order_id, id_of(0, 1));
    errors++;
  end
  run(cancel_cmd(id_of(0, 0), 1, 1));
  expect_last(EVT_REJECT, RSN_UNKNOWN_ORDER, "stale cancel after reuse");

  // A filled order, 300 IOCs, then the stale cancel of the filled order
  for (int i = 1; i < SLOTS; i++) run(cancel_cmd(id_of(i, 0), 1, 1));
  run(add_cmd(1, SIDE_SELL, 40, 5, 2, 2));
  filled = observed[$-1].order_id;
  run(add_cmd(1, SIDE_BUY, 40, 5, 3, 3, TIF_IOC));
  for (int i = 0; i < 300; i++) begin
    send(add_cmd(1, (i % 2) ? SIDE_BUY : SIDE_SELL, 30 + i % 7, 1 + i % 5, 3, 3, TIF_IOC));
    if (i % 20 == 0) send(add_cmd(1, SIDE_SELL, 60, 2, 2, 2));
  end
  drain();
  run(cancel_cmd(filled, 2, 2));
  expect_last(EVT_REJECT, RSN_UNKNOWN_ORDER, "stale cancel of a filled order");
endtask

task automatic test_exhaust();
  for (int i = 0; i < SLOTS; i++) send(add_cmd(i % INSTRS, SIDE_BUY, 10 + i % 30, 3, 1, 1));
  drain();
  run(add_cmd(0, SIDE_BUY, 20, 3, 1, 1));
  expect_last(EVT_REJECT, RSN_NO_FREE_SLOT, "store exhausted");

  // IOCs still run with no free slot
  run(add_cmd(0, SIDE_SELL, 5, 4, 2, 2, TIF_IOC));
  run(add_cmd(0, SIDE_BUY, 20, 3, 1, 1));
  run(cancel_cmd(id_of(9, 0), 1, 1));
  run(cancel_cmd(id_of(17, 0), 1, 1));
  run(add_cmd(1, SIDE_SELL, 200, 3, 1, 1));
  if (observed[$-1].order_id != id_of(9, 1)) begin
    $error("first reuse got %h, expected slot 9", observed[$-1].order_id);
    errors++;
  end
  run(add_cmd(1, SIDE_SELL, 200, 3, 1, 1));
  run(add_cmd(1, SIDE_SELL, 200, 3, 1, 1));
  expect_last(EVT_REJECT, RSN_NO_FREE_SLOT, "store exhausted again");

  // Empty the store through fills and refill it past the queue RAM
  for (int i = 0; i < INSTRS; i++) send(add_cmd(i, SIDE_SELL, 0, 65535, 2, 2, TIF_IOC));
  drain();
  for (int r = 0; r < 3; r++) begin
    for (int i = 0; i < SLOTS; i++) send(add_cmd(i % INSTRS, SIDE_SELL, 100 + i % 9, 2, 1, 1));
    for (int i = 0; i < SLOTS / 2; i++) send(add_cmd(i % INSTRS, SIDE_BUY, 108, 2, 2, 2));
    drain();
    for (int i = 0; i < INSTRS; i++) send(add_cmd(i, SIDE_BUY, 255, 65535, 2, 2, TIF_IOC));
    drain();
  end
endtask

task automatic test_sweep();
  // One ask on every level, a buy sweeps them all
  for (int l = 0; l < 256; l++) send(add_cmd(0, SIDE_SELL, l, 1 + l % 3, 2 + l % 2, 2));
  drain();
  run(add_cmd(0, SIDE_BUY, 255, 65535, 1, 1, TIF_IOC));
  expect_last(EVT_CANCELLED, CXL_IOC, "sweep remainder");

  // Sweep with self-trade prevention firing mid-sweep
  for (int l = 0; l < 200; l++) send(add_cmd(1, SIDE_BUY, 255 - l, 2, 2, (l == 100) ? 1 : 2));
  drain();
  run(add_cmd(1, SIDE_SELL, 0, 1000, 1, 1, TIF_IOC, 0, STP_RESTING));
  for (int l = 0; l < 200; l++) send(add_cmd(2, SIDE_BUY, 255 - l, 2, 2, (l == 100) ? 1 : 2));
  drain();
  run(add_cmd(2, SIDE_SELL, 0, 1000, 1, 1, TIF_REST, 0, STP_AGGRESSOR));
  expect_last(EVT_CANCELLED, CXL_STP_AGGRESSOR, "sweep stopped by STP");

  // FOK over all 256 levels with same-firm orders inside its range, for
  // each self-trade mode, one short of the fillable quantity and exact. The
  // other books are emptied first, so all 256 slots are free.
  for (int i = 0; i < 3; i++) begin
    run(add_cmd(i, SIDE_SELL, 0, 65535, 4, 4, TIF_IOC));
    run(add_cmd(i, SIDE_BUY, 255, 65535, 4, 4, TIF_IOC));
  end
  for (int stp = 0; stp < 4; stp++) begin
    int fillable = 0;
    bit stopped = 0;
    for (int l = 0; l < 256; l++) begin
      bit same = (l % 37) == 20;
      int qty = 1 + l % 3;
      send(add_cmd(3, SIDE_SELL, l, qty, same ? 1 : 2, same ? 1 : 2, TIF_REST, (l % 5 == 0) ? 1 : 0
           ));
      if (same) stopped = stopped || (stp == STP_AGGRESSOR) || (stp == STP_BOTH);
      if (!stopped && !(same && stp == STP_RESTING)) fillable += qty;
    end
    drain();
    run(add_cmd(3, SIDE_BUY, 255, fillable + 1, 3, 1, TIF_FOK, 0, stp));
    expect_last(EVT_CANCELLED, CXL_FOK, "FOK over 256 levels one short");
    run(add_cmd(3, SIDE_BUY, 255, fillable, 3, 1, TIF_FOK, 0, stp));
    expect_last(EVT_LEVEL, 0, "FOK over 256 levels filled in full");
    run(add_cmd(3, SIDE_BUY, 255, 65535, 4, 4, TIF_IOC));
  end
endtask

task automatic test_replace();
  run(add_cmd(0, SIDE_BUY, 100, 10, 1, 1));
  run(add_cmd(0, SIDE_BUY, 100, 20, 2, 1));
  run(add_cmd(0, SIDE_BUY, 100, 30, 3, 2));
  run(add_cmd(0, SIDE_SELL, 120, 30, 4, 3));

  // Decrease keeps the place, increase and same quantity move to the tail
  run(replace_cmd(id_of(0, 0), 0, 100, 5, 1, 1));
  run(replace_cmd(id_of(1, 0), 0, 100, 25, 2, 1));
  run(replace_cmd(id_of(0, 0), 0, 100, 5, 1, 1));
  run(add_cmd(0, SIDE_SELL, 100, 12, 5, 4, TIF_IOC));

  // Price change, crossing replace, zero quantity, stale
  run(replace_cmd(id_of(2, 0), 0, 98, 30, 3, 2));
  run(replace_cmd(id_of(3, 0), 0, 95, 40, 4, 3));
  run(replace_cmd(id_of(2, 0), 0, 98, 0, 3, 2));
  run(replace_cmd(id_of(2, 0), 0, 98, 10, 3, 2));
  expect_last(EVT_REJECT, RSN_UNKNOWN_ORDER, "stale replace");

  // Instrument mismatch
  run(add_cmd(0, SIDE_BUY, 90, 10, 2, 1));
  begin
    order_id_t id = last_ack();
    run(replace_cmd(id, 1, 98, 10, 2, 1));
    expect_last(EVT_REJECT, RSN_INSTRUMENT_MISMATCH, "instrument mismatch");

    // Post-only replace that would cross leaves the order alone
    run(add_cmd(0, SIDE_SELL, 130, 9, 4, 3));
    run(replace_cmd(id, 0, 130, 10, 2, 1, STP_NONE, 1));
    expect_last(EVT_REJECT, RSN_POST_ONLY, "post-only replace");
    run(replace_cmd(id, 0, 130, 4, 2, 1, STP_NONE, 0));
  end

  // Crossing replace with self-trade prevention
  run(add_cmd(1, SIDE_SELL, 70, 5, 4, 3));
  run(add_cmd(1, SIDE_BUY, 60, 5, 6, 3));
  run(replace_cmd(last_ack(), 1, 75, 8, 6, 3, STP_BOTH));
  run(add_cmd(1, SIDE_SELL, 70, 5, 4, 3));
  run(add_cmd(1, SIDE_BUY, 60, 5, 6, 3));
  run(replace_cmd(last_ack(), 1, 75, 8, 6, 3, STP_AGGRESSOR));
  expect_last(EVT_CANCELLED, CXL_STP_AGGRESSOR, "replace stopped by STP");

  // Iceberg of display 10 and open 50 with 3 still shown. A kept replace
  // leaves 3 shown, a lower one cuts it, and a moved one shows 10 again.
  run(add_cmd(2, SIDE_SELL, 150, 50, 1, 1, TIF_REST, 10));
  begin
    order_id_t id = last_ack();
    run(add_cmd(2, SIDE_BUY, 150, 7, 2, 2, TIF_IOC));
    run(replace_cmd(id, 2, 150, 40, 1, 1));
    expect_shown(3, "kept iceberg replace");
    run(replace_cmd(id, 2, 150, 2, 1, 1));
    expect_shown(2, "kept iceberg replace below the shown part");
    run(replace_cmd(id, 2, 152, 40, 1, 1));
    expect_shown(10, "moved iceberg replace");
  end
endtask

// The last event is the LEVEL event of a level holding one order
function automatic void expect_shown(int unsigned quantity, string what);
  if (observed.size() == 0 || observed[$].kind != EVT_LEVEL || observed[$].quantity != quantity)
  begin
    $error("%s: level shows %0d, expected %0d", what,
           (observed.size() != 0) ? observed[$].quantity : 0, quantity);
    errors++;
  end
endfunction

task automatic test_mass();
  lane_cmd_t c;
  // Sparse book of three sessions in two firms
  for (int i = 0; i < 120; i++)
    send(add_cmd(
         i % INSTRS,
         i % 2,
         (i % 2) ? 140 + i % 7 : 100 - i % 9,
         1 + i % 5,
         1 + i % 3,
         (i % 3 == 2) ? 2 : 1
         ));
  drain();
  for (int i = 0; i < 40; i++) send(cancel_cmd(id_of(3 * i, 0), 1, 1));
  drain();
  c = blank_cmd();
  c.op = CMD_MASS_CANCEL;
  c.mass_scope = SCOPE_SESSION;
  c.mass_target = 2;
  c.client_id = 48'h1234;
  run(c);
  c.mass_scope  = SCOPE_FIRM;
  c.mass_target = 2;
  run(c);
  c.mass_target = 7;
  run(c);
  expect_last(EVT_NONE, 0, "mass cancel with no match");

  // Kill of every order of a session in a full store, then a rebuild, with
  // book and free-queue accesses per order
  for (int phase = 0; phase < 3; phase++) begin
    longint unsigned book_start = book_accesses();
    longint unsigned free_start = hsm_ram_stats_pkg::total("u_store.u_free");
    int first = observed.size();
    int orders = 0;
    real book_mean;
    if (phase == 1) begin
      c.mass_scope = SCOPE_SESSION;
      c.kill = 1'b1;
      c.mass_target = 1;
      send(c);
    end else begin
      for (int i = 0; i < SLOTS; i++)
      send(add_cmd(i % INSTRS, i % 2, (i % 2) ? 140 : 100, 1, 1, 1));
    end
    drain();
    for (int i = first; i < observed.size(); i++) begin
      if (observed[i].kind == ((phase == 1) ? EVT_CANCELLED : EVT_ACK)) orders++;
    end
    book_mean = real'(book_accesses() - book_start) / orders;
    $display("%s: %0d orders, book accesses %0.2f, free queue %0.2f an order",
             (phase == 0) ? "fill" : (phase == 1) ? "kill" : "rebuild", orders, book_mean,
             real'(hsm_ram_stats_pkg::total("u_store.u_free") - free_start) / orders);
    // The kill figure includes the scan reads, which the target leaves out
    if ((phase != 1) && (book_mean > 4.0)) begin
      $error("book accesses %0.2f an order above target", book_mean);
      errors++;
    end
  end
endtask

longint mass_busy;

always @(posedge clk) begin
  if ((u_dut.u_matcher.u_command.state != 0) && (u_dut.u_matcher.u_command.cmd.op == CMD_MASS_CANCEL)) mass_busy++;
end

// Store filled from the never-used counter, cancels, a mass cancel that
// matches nothing, then adds that reuse the freed slots in order. The
// commands follow each other with no drain in between.
task automatic test_mass_refill();
  lane_cmd_t c;
  int unsigned freed[$];
  int unsigned stride = (SLOTS > 97) ? 97 : 33;
  int cancels = (SLOTS >= 128) ? 40 : 3;
  int first;
  for (int i = 0; i < SLOTS; i++) send(add_cmd(i % INSTRS, SIDE_BUY, 10 + i % 100, 1, 2, 2));
  drain();
  first = observed.size();
  for (int i = 0; i < cancels; i++) begin
    freed.push_back((i * stride) % SLOTS);
    send(cancel_cmd(id_of(freed[$], 0), 2, 2));
  end
  c = blank_cmd();
  c.op = CMD_MASS_CANCEL;
  c.mass_scope = SCOPE_SESSION;
  c.mass_target = 9;
  c.client_id = 48'h5151;
  send(c);
  for (int i = 0; i <= cancels; i++) send(add_cmd(1, SIDE_SELL, 200, 1, 2, 2));
  mass_busy = 0;
  drain();
  $display("mass cancel over a full store, no match: %0d cycles", mass_busy);
  if (mass_busy == 0 || mass_busy > SLOTS / 4 + 2 * ((SLOTS + 127) / 128) + 4) begin
    $error("mass-cancel scan of %0d slots took %0d cycles", SLOTS, mass_busy);
    errors++;
  end

  // Two events a cancel, the end mark of the mass cancel, then an ACK and a
  // LEVEL event for each add and the final reject
  if (observed.size() != first + 2 * cancels + 1 + 2 * cancels + 1) begin
    $error("%0d events after the fill, expected %0d", observed.size() - first, 4 * cancels + 2);
    errors++;
  end else begin
    if (observed[first+2*cancels].kind != EVT_NONE) begin
      $error("mass cancel with no match did not end with the end mark");
      errors++;
    end
    for (int i = 0; i < cancels; i++) begin
      event_t ack = observed[first+2*cancels+1+2*i];
      if (ack.kind != EVT_ACK || ack.order_id != id_of(freed[i], 1)) begin
        $error("add %0d after the mass cancel got %h, expected slot %0d generation 1", i,
               ack.order_id, freed[i]);
        errors++;
      end
    end
  end
  expect_last(EVT_REJECT, RSN_NO_FREE_SLOT, "store full again");
endtask

task automatic test_types();
  // Post-only
  run(add_cmd(0, SIDE_SELL, 100, 10, 1, 1));
  run(add_cmd(0, SIDE_BUY, 100, 5, 2, 2, TIF_REST, 0, STP_NONE, 1));
  expect_last(EVT_REJECT, RSN_POST_ONLY, "post-only");
  run(add_cmd(0, SIDE_BUY, 99, 5, 2, 2, TIF_REST, 0, STP_NONE, 1));

  // Iceberg refresh at the back of the level
  run(add_cmd(1, SIDE_SELL, 50, 100, 1, 1, TIF_REST, 10));
  run(add_cmd(1, SIDE_SELL, 50, 20, 2, 2));
  run(add_cmd(1, SIDE_BUY, 50, 15, 3, 3, TIF_IOC));
  run(add_cmd(1, SIDE_BUY, 50, 60, 3, 3, TIF_IOC));
  run(add_cmd(1, SIDE_SELL, 50, 30, 4, 4, TIF_REST, 7));
  run(add_cmd(1, SIDE_BUY, 50, 200, 3, 3, TIF_IOC));

  // FOK exact to visible plus hidden, one short, and over levels
  run(add_cmd(2, SIDE_SELL, 40, 50, 1, 1, TIF_REST, 5));
  run(add_cmd(2, SIDE_SELL, 41, 30, 2, 2));
  run(add_cmd(2, SIDE_BUY, 41, 81, 3, 3, TIF_FOK));
  expect_last(EVT_CANCELLED, CXL_FOK, "FOK one short");
  run(add_cmd(2, SIDE_BUY, 41, 80, 3, 3, TIF_FOK));
  run(add_cmd(2, SIDE_BUY, 41, 1, 3, 3, TIF_FOK));
  expect_last(EVT_CANCELLED, CXL_FOK, "FOK on an empty side");

  // FOK over levels of every bank, with icebergs, one short then exact, on
  // both sides
  for (int side = 0; side < 2; side++) begin
    int total = 0;
    for (int l = 0; l < 11; l++) begin
      int level = (side == 0) ? 60 + 3 * l : 200 - 3 * l;
      run(add_cmd(2, !side, level, 7 + l, 4, 4, TIF_REST, (l % 3 == 0) ? 2 : 0));
      total += 7 + l;
    end
    run(add_cmd(2, side, (side == 0) ? 90 : 170, total + 1, 3, 3, TIF_FOK));
    expect_last(EVT_CANCELLED, CXL_FOK, "FOK over eleven levels one short");
    run(add_cmd(2, side, (side == 0) ? 87 : 173, total - 7 - 10, 3, 3, TIF_FOK));
    run(add_cmd(2, side, (side == 0) ? 255 : 0, 17, 3, 3, TIF_FOK));
  end

  // FOK with each self-trade mode and same-firm quantity in range
  for (int stp = 0; stp < 4; stp++) begin
    run(add_cmd(3, SIDE_SELL, 40, 10, 1, 1, TIF_REST, 4));
    run(add_cmd(3, SIDE_SELL, 40, 10, 2, 5));
    run(add_cmd(3, SIDE_SELL, 41, 10, 4, 4));
    run(add_cmd(3, SIDE_BUY, 41, 14, 3, 5, TIF_FOK, 0, stp));
    run(add_cmd(3, SIDE_BUY, 41, 4, 3, 5, TIF_FOK, 0, stp));
    run(add_cmd(3, SIDE_BUY, 41, 20, 3, 5, TIF_FOK, 0, stp));
    run(add_cmd(3, SIDE_BUY, 255, 1000, 6, 6, TIF_IOC));
  end

  // Self-trade modes on a plain add
  for (int stp = 1; stp < 4; stp++) begin
    run(add_cmd(0, SIDE_BUY, 30, 10, 1, 7));
    run(add_cmd(0, SIDE_BUY, 30, 10, 2, 8));
    run(add_cmd(0, SIDE_SELL, 30, 15, 3, 7, TIF_REST, 0, stp));
    run(add_cmd(0, SIDE_SELL, 0, 1000, 4, 9, TIF_IOC));
  end
endtask

// ==========================================================================
// Uncross
// ==========================================================================

function automatic lane_cmd_t call_add(int unsigned instr, bit side, int unsigned level,
                                       int unsigned qty, int unsigned session,
                                       int unsigned display = 0);
  lane_cmd_t c = add_cmd(instr, side, level, qty, session, session, TIF_REST, display);
  c.match = 1'b0;
  return c;
endfunction

// The auction event of the last uncross, checked against a hand-worked result
function automatic void expect_auction(longint price, longint volume, longint imbalance,
                                       bit surplus, string what);
  for (int i = observed.size() - 1; i >= 0; i--) begin
    if (observed[i].kind == EVT_AUCTION) begin
      if (longint'($signed(observed[i].price)) != price || observed[i].quantity != volume ||
          observed[i].client_id != imbalance || observed[i].side != surplus) begin
        $error("%s: auction at %0d for %0d, imbalance %0d side %0d, expected %0d for %0d, %0d %0d",
               what, $signed(observed[i].price), observed[i].quantity, observed[i].client_id,
               observed[i].side, price, volume, imbalance, surplus);
        errors++;
      end
      return;
    end
  end
  $error("%s: no auction event", what);
  errors++;
endfunction

// Every order of both sides of one instrument removed
task automatic clear_instrument(int unsigned instr);
  run(add_cmd(instr, SIDE_BUY, 255, 65535, 30, 30, TIF_IOC));
  run(add_cmd(instr, SIDE_SELL, 0, 65535, 30, 30, TIF_IOC));
endtask

task automatic test_uncross();
  longint base = BASE_PRICE;

  // One side empty, then a book that does not cross
  run(call_add(0, SIDE_BUY, 100, 10, 1));
  run(call_add(0, SIDE_BUY, 101, 5, 2));
  run(uncross_cmd(0, 1100));
  expect_auction(1100, 0, 0, 0, "bids only");
  run(call_add(0, SIDE_SELL, 102, 10, 3));
  run(uncross_cmd(0, 1050));
  expect_auction(1050, 0, 0, 0, "no cross");
  clear_instrument(0);

  // Tied volume at levels 100 to 110, where the imbalance is 0 up to 104
  run(call_add(0, SIDE_BUY, 110, 10, 1));
  run(call_add(0, SIDE_SELL, 100, 10, 2));
  run(call_add(0, SIDE_SELL, 105, 5, 3));
  run(uncross_cmd(0, base + 200));
  expect_auction(base + 104, 10, 0, 0, "tied volume");
  clear_instrument(0);

  // Tied volume and imbalance: the reference decides, inside and outside
  // the range, and outside the band and the 32-bit range of levels
  begin
    longint refs[6] = '{base + 105, base + 50, base + 400, -64'sd2147483648, 2147483647, 0};
    longint want[6] = '{base + 105, base + 100, base + 110, base + 100, base + 110, base + 100};
    foreach (refs[i]) begin
      run(call_add(0, SIDE_BUY, 110, 10, 1));
      run(call_add(0, SIDE_SELL, 100, 10, 2));
      run(uncross_cmd(0, int'(refs[i])));
      expect_auction(want[i], 10, 0, 0, "tied imbalance");
    end
  end

  // The best prices always form one run of levels, so two levels at equal
  // distance from the reference never both qualify. The reference in the
  // middle of an even run picks itself.
  run(call_add(0, SIDE_BUY, 111, 6, 1));
  run(call_add(0, SIDE_SELL, 100, 6, 2));
  run(uncross_cmd(0, base + 106));
  expect_auction(base + 106, 6, 0, 0, "reference inside the run");

  // Crossing at level 0 and level 255, with the surplus on either side
  run(call_add(0, SIDE_BUY, 0, 5, 1));
  run(call_add(0, SIDE_SELL, 0, 3, 2));
  run(uncross_cmd(0, base + 128));
  expect_auction(base, 3, 2, 0, "cross at level 0");
  clear_instrument(0);
  run(call_add(0, SIDE_BUY, 255, 4, 1));
  run(call_add(0, SIDE_SELL, 255, 6, 2));
  run(uncross_cmd(0, base));
  expect_auction(base + 255, 4, 2, 1, "cross at level 255");
  clear_instrument(0);
  run(call_add(0, SIDE_BUY, 255, 7, 1));
  run(call_add(0, SIDE_SELL, 0, 7, 2));
  run(uncross_cmd(0, base - 10));
  expect_auction(base, 7, 0, 0, "full band, reference below");
  run(call_add(0, SIDE_BUY, 255, 7, 1));
  run(call_add(0, SIDE_SELL, 0, 7, 2));
  run(uncross_cmd(0, base + 300));
  expect_auction(base + 255, 7, 0, 0, "full band, reference above");

  // Hidden quantity decides the price: shown only, the volume would be 1
  run(call_add(1, SIDE_BUY, 110, 10, 1, 1));
  run(call_add(1, SIDE_SELL, 100, 6, 2));
  run(call_add(1, SIDE_SELL, 108, 3, 3));
  run(uncross_cmd(1, 2 * base));
  expect_auction(2 * base + 108, 9, 1, 0, "hidden quantity");
  clear_instrument(1);

  // Icebergs on both sides refreshed alone and behind others, several
  // levels emptied on each side, partial heads left at the end
  run(call_add(2, SIDE_BUY, 120, 40, 1, 3));
  run(call_add(2, SIDE_BUY, 120, 4, 2));
  run(call_add(2, SIDE_BUY, 120, 9, 3, 2));
  run(call_add(2, SIDE_BUY, 118, 5, 4));
  run(call_add(2, SIDE_BUY, 117, 30, 5, 7));
  run(call_add(2, SIDE_BUY, 90, 8, 6));
  run(call_add(2, SIDE_SELL, 100, 12, 7, 5));
  run(call_add(2, SIDE_SELL, 101, 3, 8));
  run(call_add(2, SIDE_SELL, 101, 3, 9));
  run(call_add(2, SIDE_SELL, 110, 50, 10, 4));
  run(call_add(2, SIDE_SELL, 110, 6, 11));
  run(call_add(2, SIDE_SELL, 119, 20, 12));
  run(uncross_cmd(2, 3 * base + 115));
  run(uncross_cmd(2, 3 * base + 115));
  expect_auction(3 * base + 115, 0, 0, 0, "uncrossed book");

  // Equal orders on both sides, so every fill takes both heads
  for (int i = 0; i < 12; i++) begin
    send(call_add(3, SIDE_BUY, 130 + i % 3, 5, 1 + i % 4));
    send(call_add(3, SIDE_SELL, 126 + i % 4, 5, 5 + i % 4));
  end
  drain();
  run(uncross_cmd(3, 4 * base + 128));

  // A walk: uncrosses without end marks, closed by the end command, sent
  // back to back
  for (int i = 0; i < INSTRS; i++) begin
    send(call_add(i, SIDE_BUY, 60 + i, 7 + i, 1));
    send(call_add(i, SIDE_SELL, 55, 5, 2, 2));
    send(call_add(i, SIDE_SELL, 58 + 2 * i, 6, 3));
  end
  for (int i = 0; i < INSTRS; i++) send(uncross_cmd(i, BASE_PRICE * (i + 1) + 57, 0));
  begin
    lane_cmd_t c = blank_cmd();
    c.op = CMD_END;
    send(c);
  end
  drain();
  for (int i = 0; i < INSTRS; i++) clear_instrument(i);
endtask

// Store of 64 slots full of a crossed book, uncrossed, then refilled from
// the slots that the uncross freed
task automatic test_uncross_exhaust();
  for (int i = 0; i < SLOTS; i++)
    send(call_add(i % INSTRS, i % 2, (i % 2) ? 100 + i % 7 : 103 - i % 5, 1 + i % 9, 1 + i % 5,
                  (i % 11 == 0) ? 2 : 0));
  drain();
  run(call_add(0, SIDE_BUY, 50, 3, 1));
  expect_last(EVT_REJECT, RSN_NO_FREE_SLOT, "store full before the uncross");
  for (int i = 0; i < INSTRS; i++) run(uncross_cmd(i, BASE_PRICE * (i + 1) + 101));
  for (int i = 0; i < SLOTS / 2; i++) send(add_cmd(i % INSTRS, SIDE_BUY, 20 + i % 30, 2, 1, 1));
  drain();
endtask

// Full size: every instrument with a random crossed book, one walk over all
// 256 under backpressure and random spacing
task automatic test_uncross_walk();
  int orders = 60;
  longint start;
  lane_cmd_t c;
  void'($value$plusargs("ORDERS=%d", orders));
  rng = $urandom | 1;
  for (int i = 0; i < INSTRS; i++) begin
    for (int k = 0; k < orders; k++) begin
      bit side = next_random(2);
      int unsigned level = (side == SIDE_BUY) ? 80 + next_random(60) : 100 + next_random(60);
      int unsigned qty = 1 + next_random(500);
      send(call_add(i, side, level, qty, 1 + next_random(9),
                    (next_random(5) == 0) ? 1 + next_random(qty) : 0));
    end
  end
  drain();
  ready_percent = 70;
  gap_max = 4;
  gap_zero_percent = 50;
  start = cycle;
  for (int i = 0; i < INSTRS; i++)
    send(uncross_cmd(i, BASE_PRICE * (i + 1) + 60 + next_random(100), 0));
  c = blank_cmd();
  c.op = CMD_END;
  send(c);
  drain();
  $display("walk of %0d instruments with %0d orders each: %0d cycles", INSTRS, orders,
           cycle - start);
  ready_percent = 100;
  gap_max = 0;
  for (int i = 0; i < INSTRS; i++) begin
    if (model.book_crossed(i)) begin
      $error("instrument %0d still crossed after the walk", i);
      errors++;
    end
  end
endtask

// ==========================================================================
// Random stream
// ==========================================================================

// With uncrosses, instruments leave OPEN for a call phase, where adds rest
// without matching, and come back through an uncross or a walk
bit in_call[INSTRS];
lane_cmd_t walk_queue[$];

function automatic lane_cmd_t phase_cmd();
  int unsigned instr = next_random(INSTRS);
  if (next_random(4) == 0) begin
    lane_cmd_t c = blank_cmd();
    for (int i = 0; i < INSTRS; i++) begin
      if (in_call[i]) walk_queue.push_back(uncross_cmd(i, BASE_PRICE * (i + 1) + 90 +
                                                       next_random(40), 0));
      in_call[i] = 0;
    end
    c.op = CMD_END;
    walk_queue.push_back(c);
    return walk_queue.pop_front();
  end
  if (!in_call[instr]) begin
    in_call[instr] = 1;
    return random_cmd();
  end
  in_call[instr] = 0;
  return uncross_cmd(instr, BASE_PRICE * (instr + 1) + 90 + next_random(40));
endfunction

function automatic lane_cmd_t random_cmd();
  int unsigned pick = next_random(100);
  lane_cmd_t phased;
  int unsigned instr = next_random(INSTRS);
  int unsigned session = 1 + next_random(6);
  int unsigned firm = session % 3;
  bit side = next_random(2);
  int unsigned level = side == SIDE_BUY ? 90 + next_random(25) : 105 + next_random(25);
  int unsigned qty = 1 + next_random(40);
  int unsigned live[$];
  lane_cmd_t c;
  if (walk_queue.size() != 0) return walk_queue.pop_front();
  if (use_uncross && next_random(40) == 0) return phase_cmd();
  foreach (model.orders[s]) if (model.orders[s].valid) live.push_back(s);

  if (pick < 30 && live.size() != 0) begin
    int unsigned s = live[next_random(live.size())];
    int unsigned owner = model.orders[s].session;
    int unsigned how = next_random(10);
    if (how == 0) return cancel_cmd(id_of(s, model.orders[s].gen + 1), owner, owner % 3);
    if (how == 1) return cancel_cmd(id_of(s, model.orders[s].gen), session, firm, 1);
    return cancel_cmd(id_of(s, model.orders[s].gen), owner, owner % 3);
  end
  if (pick < 42 && use_replace && live.size() != 0) begin
    int unsigned s = live[next_random(live.size())];
    int unsigned owner = model.orders[s].session;
    int unsigned new_level = (next_random(
        2
    ) != 0) ? model.orders[s].level : (model.orders[s].side == SIDE_BUY ? 95 + next_random(
        25
    ) : 100 + next_random(
        25
    ));
    int unsigned new_qty = next_random(8) == 0 ? 0 : 1 + next_random(40);
    c = replace_cmd(
        id_of(
            s, model.orders[s].gen
        ),
        (next_random(
            20
        ) == 0) ? (model.orders[s].instr + 1) % INSTRS : model.orders[s].instr,
        new_level,
        new_qty,
        owner,
        owner % 3,
        use_stp ? next_random(
            4
        ) : STP_NONE,
        use_post_only && next_random(
            4) == 0
    );
    if (use_uncross && in_call[c.local_instr]) c.match = 1'b0;
    return c;
  end
  if (pick < 34) return cancel_cmd(id_of(next_random(SLOTS + 8), next_random(3)), session, firm);
  c = add_cmd(instr, side, level, qty, session, firm);
  case (next_random(
      10
  ))
    0, 1: c.tif = TIF_IOC;
    2: begin
      c.tif = use_fok ? TIF_FOK : TIF_IOC;
      c.quantity = QTY_W'(1 + next_random(120));
    end
    3: begin
      c.market = 1'b1;
      c.level = (side == SIDE_BUY) ? 8'd255 : 8'd0;
      c.tif = (next_random(2) != 0) ? TIF_IOC : TIF_REST;
    end
    default: ;
  endcase
  if (use_iceberg && c.tif == TIF_REST && next_random(4) == 0) begin
    c.display = QTY_W'(1 + next_random(c.quantity));
  end
  if (use_stp) c.stp = 2'(next_random(4));
  if (use_post_only && c.tif == TIF_REST && !c.market && next_random(5) == 0) c.post_only = 1'b1;
  if (use_uncross && in_call[instr] && c.op == CMD_ADD) begin
    c.match = 1'b0;
    c.tif = TIF_REST;
    c.post_only = 1'b0;
  end
  if (next_random(use_mass ? 60 : 200) == 0) begin
    c = blank_cmd();
    c.op = (next_random(2) != 0) ? CMD_END : (use_mass ? CMD_MASS_CANCEL : CMD_UNCROSS);
    c.mass_scope = next_random(2);
    c.kill = next_random(4) == 0;
    c.mass_target = SESSION_W'(c.mass_scope ? next_random(3) : 1 + next_random(6));
    c.client_id = CLIENT_ID_W'(next_random(32'hFFFF_FFFF));
    if (c.op == CMD_UNCROSS) begin
      c = uncross_cmd(instr, BASE_PRICE * (instr + 1) + next_random(256));
      in_call[instr] = 0;
    end
  end
  return c;
endfunction

task automatic run_random(int count, int unsigned seed);
  rng = seed | 1;
  foreach (in_call[i]) in_call[i] = 0;
  walk_queue.delete();
  if (use_prefill) prefill_store();
  for (int i = 0; i < count || walk_queue.size() != 0; i++) begin
    // Generate against the model state after every earlier command
    while (pending.size() != 0) @(posedge clk);
    pending.push_back(random_cmd());
    if (i % 64 == 0) check_book();
  end
  drain();
  check_book();
  check_conservation();
endtask

// Every slot taken from the never-used counter by resting orders away from
// the random price range, so later slots come from the free-slot queue only
task automatic prefill_store();
  for (int i = 0; i < SLOTS; i++) begin
    int unsigned instr = next_random(INSTRS);
    bit side = next_random(2);
    int unsigned offset = next_random(30);
    int unsigned level = (side == SIDE_BUY) ? 60 + offset : 130 + offset;
    int unsigned qty = 1 + next_random(40);
    int unsigned session = 1 + next_random(6);
    lane_cmd_t c = add_cmd(instr, side, level, qty, session, session % 3);
    if (use_iceberg && next_random(4) == 0) c.display = QTY_W'(1 + next_random(c.quantity));
    send(c);
  end
  drain();
  if (model.never_used != SLOTS) begin
    $error("prefill used %0d of %0d slots", model.never_used, SLOTS);
    errors++;
  end
endtask

// Resets in mid-traffic, each followed at once by new traffic
task automatic test_reset();
  rng = $urandom | 1;
  use_replace = 1;
  use_iceberg = 1;
  ready_percent = 70;
  gap_max = 2;
  for (int r = 0; r < 4; r++) begin
    for (int i = 0; i < 300; i++) pending.push_back(random_cmd());
    repeat ($urandom_range(800, 50)) @(posedge clk);
    rst_n <= 1'b0;
    pending.delete();
    @(posedge clk);
    expected.delete();
    reset_dut();
  end
  run_random(1500, $urandom);
endtask

task automatic test_random();
  int count = 2000;
  int unsigned seed;
  event_t first_run[$];
  void'($value$plusargs("COUNT=%d", count));
  use_replace     = $test$plusargs("REPLACE");
  use_fok         = $test$plusargs("FOK");
  use_stp         = $test$plusargs("STP");
  use_iceberg     = $test$plusargs("ICEBERG");
  use_post_only   = $test$plusargs("POSTONLY");
  use_mass        = $test$plusargs("MASS");
  use_prefill     = $test$plusargs("PREFILL");
  use_uncross     = $test$plusargs("UNCROSS");
  seed            = $urandom;

  // Zero spacing, no backpressure
  gap_max         = 0;
  ready_percent   = 100;
  record_observed = 1;
  observed.delete();
  run_random(count, seed);
  first_run = observed;

  // Same stream with random spacing and backpressure
  reset_dut();
  gap_max = 6;
  gap_zero_percent = 50;
  ready_percent = 60;
  observed.delete();
  run_random(count, seed);
  if (observed.size() != first_run.size()) begin
    $error("%0d events with stalls, %0d without", observed.size(), first_run.size());
    errors++;
  end else begin
    foreach (observed[i]) begin
      if (observed[i] !== first_run[i]) begin
        $error("event %0d differs between zero spacing and stalls", i);
        errors++;
        break;
      end
    end
  end
  $display("random: %0d commands twice, %0d events each", count, first_run.size());
endtask

// ==========================================================================
// Issue intervals and RAM accesses
// ==========================================================================

longint busy_cycles;
int fok_depth[3] = '{1, 16, 256};
longint pop_cycles[$];
longint fill_cycles[$];
longint fill_prices[$];
bit measuring;

always @(posedge clk) begin
  if (measuring && (u_dut.u_matcher.u_command.state != 0)) busy_cycles++;
end

always @(posedge clk) begin
  if (measuring && u_dut.u_matcher.in_valid && u_dut.u_matcher.in_ready)
    pop_cycles.push_back(cycle);
  if (measuring && u_dut.u_matcher.sweep.emit && u_dut.u_matcher.sweep.evt.kind == EVT_FILL) begin
    fill_cycles.push_back(cycle);
    fill_prices.push_back(longint'(u_dut.u_matcher.sweep.evt.price));
  end
end

function automatic int max_interval(longint times[$]);
  int worst = 0;
  for (int i = 1; i < times.size(); i++) begin
    if (times[i] - times[i-1] > worst) worst = int'(times[i] - times[i-1]);
  end
  return worst;
endfunction

task automatic measure_interval(string name, lane_cmd_t cmds[$], int target);
  int worst;
  pop_cycles.delete();
  measuring = 1;
  foreach (cmds[i]) pending.push_back(cmds[i]);
  drain();
  measuring = 0;
  worst = max_interval(pop_cycles);
  $display("issue interval %-22s %0d cycles (target %0d, %0d commands)", name, worst, target,
           cmds.size());
  if (worst > target) begin
    $error("%s issue interval %0d above target %0d", name, worst, target);
    errors++;
  end
endtask

function automatic longint unsigned book_accesses();
  return hsm_ram_stats_pkg::total("u_store.g_banks") + hsm_ram_stats_pkg::total("u_ladder.g_banks");
endfunction

task automatic measure_access(string name, lane_cmd_t cmds[$], int target);
  longint unsigned worst = 0;
  longint unsigned sum = 0;
  longint unsigned free_before = hsm_ram_stats_pkg::total("u_store.u_free");
  longint unsigned table_before = hsm_ram_stats_pkg::total("u_ladder.u_table");
  foreach (cmds[i]) begin
    longint unsigned start = book_accesses();
    run(cmds[i]);
    sum += book_accesses() - start;
    if (book_accesses() - start > worst) worst = book_accesses() - start;
  end
  $display("accesses %-24s worst %0d mean %0.2f (target %0d), free queue %0.2f, table %0.2f", name,
           worst, real'(sum) / cmds.size(), target, real'(hsm_ram_stats_pkg::total("u_store.u_free"
           ) - free_before) / cmds.size(), real'(hsm_ram_stats_pkg::total("u_ladder.u_table"
           ) - table_before) / cmds.size());
  if (worst > target) begin
    $error("%s takes %0d book accesses, target %0d", name, worst, target);
    errors++;
  end
endtask

task automatic test_perf();
  lane_cmd_t cmds[$];

  // Non-crossing adds to occupied levels and to empty levels
  for (int i = 0; i < 60; i++)
    cmds.push_back(add_cmd(i % INSTRS, i % 2, 100 + (i % 2) * 20, 5, 1, 1));
  measure_interval("add, occupied level", cmds, 4);
  cmds.delete();
  for (int i = 0; i < 40; i++) cmds.push_back(add_cmd(i % INSTRS, SIDE_BUY, 50 + i, 5, 1, 1));
  measure_interval("add, empty level", cmds, 4);
  cmds.delete();

  // Cancels of middle orders
  for (int i = 0; i < 40; i++)
    cmds.push_back(cancel_cmd(id_of(4 * (i / 4) + 8 + (i % 4), 0), 1, 1));
  measure_interval("cancel", cmds, 4);
  cmds.delete();

  // Replaces that move to another occupied level
  for (int i = 0; i < 12; i++)
    cmds.push_back(replace_cmd(id_of(i, 0), i % INSTRS, (i % 2) ? 121 : 101, 6, 1, 1));
  measure_interval("replace, moved", cmds, 6);
  cmds.delete();

  // Fills within a level and from one level to the next
  for (int i = 0; i < 30; i++) send(add_cmd(3, SIDE_SELL, 200 + i / 10, 2, 2, 2));
  drain();
  fill_cycles.delete();
  fill_prices.delete();
  measuring = 1;
  run(add_cmd(3, SIDE_BUY, 255, 100, 1, 1, TIF_IOC));
  measuring = 0;
  begin
    int same_level = 0;
    int next_level = 0;
    for (int i = 1; i < fill_cycles.size(); i++) begin
      int step = int'(fill_cycles[i] - fill_cycles[i-1]);
      if (fill_prices[i] == fill_prices[i-1]) begin
        if (step > same_level) same_level = step;
      end else if (step > next_level) begin
        next_level = step;
      end
    end
    $display("issue interval %-22s %0d cycles (target 2, %0d fills)", "fill, same level",
             same_level, fill_cycles.size());
    $display("issue interval %-22s %0d cycles", "fill, next level", next_level);
    if (same_level > 2 || fill_cycles.size() < 30) begin
      $error("fill interval %0d above target 2", same_level);
      errors++;
    end
  end

  // Book RAM accesses, one command at a time
  for (int i = 0; i < 24; i++) cmds.push_back(add_cmd(2, i % 2, 60 + (i % 2) * 100, 3, 1, 1));
  measure_access("add, occupied level", cmds, 4);
  cmds.delete();
  for (int i = 0; i < 24; i++) cmds.push_back(add_cmd(1, SIDE_BUY, 10 + i, 3, 1, 1));
  measure_access("add, empty level", cmds, 4);
  cmds.delete();
  // Six orders on each of three levels, cancelled middle first, then head
  // and tail
  begin
    order_id_t ids[3][6];
    for (int l = 0; l < 3; l++) begin
      for (int i = 0; i < 6; i++) begin
        run(add_cmd(0, SIDE_BUY, 20 + l, 2, 1, 1));
        ids[l][i] = last_ack();
      end
    end
    foreach (ids[l]) begin
      foreach (ids[l][k]) begin
        int order[6] = '{2, 3, 1, 4, 0, 5};
        cmds.push_back(cancel_cmd(ids[l][order[k]], 1, 1));
      end
    end
  end
  measure_access("cancel", cmds, 5);

  // Mass cancel with no match over a full store, then a kill of every order
  begin
    lane_cmd_t c = blank_cmd();
    longint unsigned free_start;
    int live = 0;
    foreach (model.orders[i]) if (model.orders[i].valid) live++;
    for (int i = live; i < SLOTS; i++) send(add_cmd(i % INSTRS, SIDE_BUY, 5 + i % 50, 1, 1, 1));
    drain();
    c.op = CMD_MASS_CANCEL;
    c.mass_target = 9;
    busy_cycles = 0;
    measuring = 1;
    run(c);
    measuring = 0;
    $display("mass cancel, no match        %0.2f slots a cycle (%0d slots, %0d cycles)",
             real'(SLOTS) / busy_cycles, SLOTS, busy_cycles);
    if (busy_cycles > SLOTS / 4 + 2 * (SLOTS / 128) + 4) begin
      $error("mass-cancel scan reads fewer than four slots a cycle");
      errors++;
    end
    c.kill = 1'b1;
    c.mass_target = 1;
    busy_cycles = 0;
    free_start = hsm_ram_stats_pkg::total("u_store.u_free");
    measuring = 1;
    run(c);
    measuring = 0;
    $display("kill                         %0.2f cycles an order (%0d orders), free queue %0.2f",
             real'(busy_cycles) / SLOTS, SLOTS, real'(hsm_ram_stats_pkg::total("u_store.u_free"
             ) - free_start) / SLOTS);
  end
  // FOK first fill over 1, 16 and 256 occupied levels
  run(add_cmd(3, SIDE_BUY, 255, 65535, 7, 7, TIF_IOC));
  run(add_cmd(3, SIDE_SELL, 0, 65535, 7, 7, TIF_IOC));
  foreach (fok_depth[d]) begin
    int k = fok_depth[d];
    int latency;
    for (int l = 0; l < k; l++) send(add_cmd(3, SIDE_SELL, 255 - l, 2, 2, 2));
    drain();
    pop_cycles.delete();
    fill_cycles.delete();
    fill_prices.delete();
    measuring = 1;
    run(add_cmd(3, SIDE_BUY, 255, 2 * k, 1, 1, TIF_FOK));
    measuring = 0;
    latency   = int'(fill_cycles[0] - pop_cycles[0]);
    $display("FOK first fill over %3d levels %0d cycles after the command (bound %0d)", k, latency,
             15 + k / 4);
    if (latency > 15 + k / 4 || fill_cycles.size() != k) begin
      $error("FOK over %0d levels: first fill after %0d cycles, %0d fills", k, latency,
             fill_cycles.size());
      errors++;
    end
  end

  hsm_ram_stats_pkg::print();
endtask

// ==========================================================================
// Uncross cycle count
// ==========================================================================

longint uncross_take;
longint uncross_result;
longint uncross_start;
longint uncross_side_end;
longint uncross_done;
longint uncross_fills[$];

always @(posedge clk) begin
  if (measuring && u_dut.u_matcher.in_valid && u_dut.u_matcher.in_ready &&
      (u_dut.u_matcher.in_cmd.op == CMD_UNCROSS))
    uncross_take = cycle;
  if (measuring && u_dut.u_matcher.u_uncross.result_valid) uncross_result = cycle;
  if (measuring && u_dut.u_matcher.u_uncross.search_start) uncross_start = cycle;
  if (measuring && u_dut.u_matcher.u_uncross.side_end && u_dut.u_matcher.u_uncross.quad_ready)
    uncross_side_end = cycle;
  if (measuring && u_dut.u_matcher.uncross.done) uncross_done = cycle;
  if (measuring && u_dut.u_matcher.uncross.emit && u_dut.u_matcher.uncross.evt.kind == EVT_FILL)
    uncross_fills.push_back(cycle);
end

// Occupied quads of the two passes, from the reference book
function automatic void count_quads(int unsigned instr, output int offer, output int either);
  offer = 0;
  either = 0;
  for (int q = 0; q < 64; q++) begin
    bit has_offer = 0;
    bit has_bid = 0;
    for (int l = 4 * q; l < 4 * q + 4; l++) begin
      has_offer |= model.level_exists(instr, SIDE_SELL, l);
      has_bid |= model.level_exists(instr, SIDE_BUY, l);
    end
    offer += has_offer;
    either += has_offer || has_bid;
  end
endfunction

// One uncross of instrument 0, measured. Returns the cycles from the
// command to the next command and checks the search part exactly.
task automatic measure_uncross(string name, int interval);
  int offer;
  int either;
  int search;
  int total;
  int worst = 0;
  count_quads(0, offer, either);
  uncross_fills.delete();
  measuring = 1;
  run(uncross_cmd(0, BASE_PRICE + 100));
  measuring = 0;
  search = int'(uncross_result - uncross_take);
  total = int'(uncross_done - uncross_take);
  for (int i = 1; i < uncross_fills.size(); i++) begin
    if (uncross_fills[i] - uncross_fills[i-1] > worst)
      worst = int'(uncross_fills[i] - uncross_fills[i-1]);
  end
  $display("uncross %-28s quads %0d+%0d, start %0d, last side end %0d, result after %0d (formula %0d), %0d fills every %0d, %0d cycles in all",
           name, offer, either, uncross_start - uncross_take, uncross_side_end - uncross_take,
           search, offer + either + 27, uncross_fills.size(), worst, total);
  if (search != offer + either + 27) begin
    $error("%s: result %0d cycles after the command, formula gives %0d", name, search,
           offer + either + 27);
    errors++;
  end
  if (uncross_fills.size() == 0 && total != offer + either + 30) begin
    $error("%s: %0d cycles without a cross, formula gives %0d", name, total, offer + either + 30);
    errors++;
  end
  if (uncross_fills.size() != 0 && total > offer + either + 34 + 9 * uncross_fills.size()) begin
    $error("%s: %0d cycles for %0d fills, above the bound", name, total, uncross_fills.size());
    errors++;
  end
  if (interval != 0 && (worst != interval || uncross_fills.size() < 2)) begin
    $error("%s: fills every %0d cycles, expected %0d", name, worst, interval);
    errors++;
  end
endtask

task automatic test_uncross_perf();
  // No cross, empty and full band
  measure_uncross("empty book", 0);
  run(call_add(0, SIDE_BUY, 100, 10, 1));
  run(call_add(0, SIDE_SELL, 110, 10, 2));
  measure_uncross("no cross", 0);
  clear_instrument(0);
  for (int l = 0; l < 128; l++) send(call_add(0, SIDE_BUY, l, 1, 1));
  for (int l = 128; l < 256; l++) send(call_add(0, SIDE_SELL, l, 1, 2));
  drain();
  measure_uncross("no cross, 256 levels", 0);
  clear_instrument(0);

  // One head leaves a level that keeps orders
  for (int i = 0; i < 20; i++) send(call_add(0, SIDE_BUY, 120, 2, 1 + i % 3));
  send(call_add(0, SIDE_SELL, 110, 1000, 5));
  drain();
  measure_uncross("heads of one level", 2);
  clear_instrument(0);

  // One head a level, each fill empties its level
  for (int i = 0; i < 20; i++) send(call_add(0, SIDE_BUY, 200 - 3 * i, 2, 1));
  send(call_add(0, SIDE_SELL, 100, 1000, 5));
  drain();
  measure_uncross("one order a level", 5);
  clear_instrument(0);

  // Equal orders, both heads leave
  for (int i = 0; i < 20; i++) begin
    send(call_add(0, SIDE_BUY, 120, 3, 1));
    send(call_add(0, SIDE_SELL, 110, 3, 2));
  end
  drain();
  measure_uncross("equal orders", 4);
  clear_instrument(0);

  // Icebergs alone at their level, and behind other orders
  send(call_add(0, SIDE_BUY, 120, 40, 1, 2));
  send(call_add(0, SIDE_SELL, 110, 1000, 5));
  drain();
  measure_uncross("iceberg alone", 3);
  clear_instrument(0);
  send(call_add(0, SIDE_BUY, 120, 40, 1, 2));
  send(call_add(0, SIDE_BUY, 120, 40, 2, 2));
  send(call_add(0, SIDE_SELL, 110, 1000, 5));
  drain();
  measure_uncross("icebergs behind others", 5);
  clear_instrument(0);

  // One order a level on both sides, each fill empties both levels
  for (int i = 0; i < 20; i++) begin
    send(call_add(0, SIDE_BUY, 200 - 3 * i, 2, 1));
    send(call_add(0, SIDE_SELL, 100 + 3 * i, 2, 2));
  end
  drain();
  measure_uncross("both levels empty", 7);
  clear_instrument(0);

  // Icebergs behind others on both sides, both move at every fill
  for (int i = 0; i < 2; i++) begin
    send(call_add(0, SIDE_BUY, 120, 40, 1 + i, 1));
    send(call_add(0, SIDE_SELL, 110, 40, 3 + i, 1));
  end
  drain();
  measure_uncross("icebergs move on both sides", 9);
  clear_instrument(0);

  // Orders on every level of both sides, crossed everywhere
  for (int l = 0; l < 128; l++) begin
    send(call_add(0, SIDE_BUY, l, 1 + l % 4, 1));
    send(call_add(0, SIDE_SELL, l, 1 + (l + 2) % 4, 2));
  end
  drain();
  measure_uncross("crossed on 128 levels", 0);
endtask

// ==========================================================================
// Test selection
// ==========================================================================

initial begin
  string name = "basic";
  cmd_if.valid = 1'b0;
  cmd_if.cfg_write = 1'b0;
  evt_if.ready = 1'b0;
  record_observed = 1;
  model = new(LANE, SLOTS);
  void'($value$plusargs("TEST=%s", name));
  reset_dut();
  case (name)
    "basic":   test_basic();
    "reuse":   test_reuse();
    "exhaust": test_exhaust();
    "sweep":   test_sweep();
    "replace": test_replace();
    "types":   test_types();
    "mass":    test_mass();
    "mass_refill": test_mass_refill();
    "reset":   test_reset();
    "random":  test_random();
    "perf":    test_perf();
    "uncross": test_uncross();
    "uncross_exhaust": test_uncross_exhaust();
    "uncross_walk": test_uncross_walk();
    "uncross_perf": test_uncross_perf();
    default: begin
      $error("unknown test %s", name);
      errors++;
    end
  endcase
  drain();
  check_book();
  if (name != "random" && name != "perf") check_conservation();
  $display("%s: %0d events checked", name, checked);
  if (checked == 0) begin
    $error("no event was checked");
    errors++;
  end
  if (errors == 0) $display("TEST PASSED");
  else $error("TEST FAILED with %0d errors", errors);
  $finish;
end
