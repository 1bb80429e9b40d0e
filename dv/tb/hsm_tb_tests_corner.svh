// ============================================================================
// hsm_tb_tests_corner.svh : directed corner cases of the book and sessions
// ============================================================================

class hsm_tb_tests_corner extends hsm_tb_tests_session;
  function new(hsm_tb_env env, bit [63:0] seed);
    super.new(env, seed);
  endfunction

  function int aggressor_filled(int session);
    int total = 0;
    foreach (env.book.reports[i])
      if (env.book.reports[i].kind == RPT_FILL && env.book.reports[i].aggressor &&
          env.book.reports[i].session == 12'(session))
        total += int'(env.book.reports[i].quantity);
    return total;
  endfunction

  // --------------------------------------------------------------------------
  // FOK against hidden quantity
  // --------------------------------------------------------------------------
  // The FOK check counts hidden quantity in full, so an FOK of exactly the
  // visible plus hidden quantity fills and one of a lot more is cancelled.
  task corner_fok_hidden();
    int seller = 1 * 256 + 3;
    int other_seller = 2 * 256 + 3;
    int buyer = 3 * 256 + 3;
    begin_test(60);
    traffic.gap_max_ns = 10;

    // Iceberg of 100 showing 10, then 30 plain one tick higher
    traffic.send(traffic.add(seller, 3, 1, traffic.base(3) + 100, 100, TIF_REST, 0, 0, STP_NONE, 10), 1);
    traffic.send(traffic.add(other_seller, 3, 1, traffic.base(3) + 101, 30), 2);
    traffic.send(traffic.add(buyer, 3, 0, traffic.base(3) + 101, 131, TIF_FOK), 3);
    traffic.send(traffic.add(buyer, 3, 0, traffic.base(3) + 101, 130, TIF_FOK), 3);

    // Icebergs on two levels, a third level beyond the limit
    traffic.send(traffic.add(seller, 4, 1, traffic.base(4) + 120, 50, TIF_REST, 0, 0, STP_NONE, 5), 1);
    traffic.send(traffic.add(other_seller, 4, 1, traffic.base(4) + 121, 70, TIF_REST, 0, 0, STP_NONE, 7), 2);
    traffic.send(traffic.add(other_seller, 4, 1, traffic.base(4) + 122, 10), 2);
    traffic.send(traffic.add(buyer, 4, 0, traffic.base(4) + 121, 120, TIF_FOK), 3);

    // Visible quantity alone, exact and one short
    traffic.send(traffic.add(seller, 5, 1, traffic.base(5) + 110, 40), 1);
    traffic.send(traffic.add(buyer, 5, 0, traffic.base(5) + 110, 41, TIF_FOK), 3);
    traffic.send(traffic.add(buyer, 5, 0, traffic.base(5) + 110, 40, TIF_FOK), 3);
    wait_sent();
    finish_check("corner_fok_hidden");
    expect_true(aggressor_filled(buyer) == 130 + 120 + 40, $sformatf("FOK fills %0d", aggressor_filled(buyer)));
    expect_true(env.book.cancel_count[C_FOK] == 2, "two FOK cancels");
    expect_true(env.book.open_orders() == 1, "only the order beyond the limit rests");
  endtask

  // --------------------------------------------------------------------------
  // Order IDs that name no order
  // --------------------------------------------------------------------------
  task corner_order_ids();
    int owner = 2 * 256 + 2;
    logic [25:0] live, gone;
    begin_test(60);
    traffic.gap_max_ns = 10;
    traffic.send(traffic.add(owner, 6, 0, traffic.base(6) + 50, 5), 2);
    live = traffic.last_order_id();
    traffic.send(traffic.add(owner, 6, 0, traffic.base(6) + 51, 5), 2);
    gone = traffic.last_order_id();
    traffic.send(traffic.cancel(owner, gone), 2);

    // Slots at and far above LANE_SLOTS, an emptied slot, a transient ID
    traffic.send(traffic.cancel(owner, make_order_id(0, 0, env.config_.lane_slots, live[7:0])), 2);
    traffic.send(traffic.replace(owner, make_order_id(0, 0, 15'h7FFF, 0), 6, traffic.base(6) + 50, 3), 2);
    traffic.send(traffic.cancel(owner, gone), 2);
    traffic.send(traffic.replace(owner, gone, 6, traffic.base(6) + 52, 3), 2);
    traffic.send(traffic.cancel(owner, make_transient_id(0, 0)), 2);
    traffic.send(traffic.cancel(owner, live), 2);
    wait_sent();
    finish_check("corner_order_ids");
    expect_true(env.book.reject_count[R_UNKNOWN_ORDER] == 5, "five unknown orders");
    expect_true(env.book.cancel_count[C_REQUESTED] == 2, "two cancels");
  endtask

  // --------------------------------------------------------------------------
  // Kill and throttle on one session
  // --------------------------------------------------------------------------
  // Two sessions have a bucket of three tokens (interval 4, depth 12), so
  // the fourth and fifth adds at one timestamp are throttled. One is then
  // killed in-band on port 4 and the other through KILL_SESSION on port 5,
  // and each kill must take the three orders that rest. A third session
  // with one token has its mass cancel and control message throttled.
  task corner_kill_throttle();
    int controller = 4 * 256;
    int in_band = 4 * 256 + 3;
    int by_register = 5 * 256 + 3;
    int single = 6 * 256;
    logic [47:0] clients[$];
    int verdicts[$];
    longint t0;
    env.standard_tables();
    env.config_.set_throttle(in_band, 4, 12);
    env.config_.set_throttle(by_register, 4, 12);
    env.config_.set_throttle(single, 4, 4);
    begin_test(200, 8, 64, 0);
    t0 = traffic.clock_ns + 200;

    // One token, then a mass cancel and a control message without one
    begin
      msg_t messages[3];
      messages[0] = traffic.add(single, 2, 1, traffic.base(2) + 200, 1);
      messages[1] = traffic.mass_cancel(single, 0, single);
      messages[2] = traffic.control(single, ACTION_REFERENCE, 2, 0, 0, traffic.base(2) + 90);
      foreach (messages[i]) begin
        send_at(messages[i], 6, t0);
        clients.push_back(messages[i].client_id);
        verdicts.push_back(i == 0 ? R_ACCEPTED : R_THROTTLED);
      end
    end

    for (int i = 0; i < 5; i++) begin
      msg_t first = traffic.add(in_band, 2, 0, traffic.base(2) + 20 + i, 1);
      msg_t second = traffic.add(by_register, 2, 0, traffic.base(2) + 40 + i, 1);
      send_at(first, 4, t0);
      send_at(second, 5, t0);
      clients.push_back(first.client_id);
      verdicts.push_back(i < 3 ? R_ACCEPTED : R_THROTTLED);
      clients.push_back(second.client_id);
      verdicts.push_back(i < 3 ? R_ACCEPTED : R_THROTTLED);
    end
    begin
      msg_t kill = traffic.control(controller, ACTION_KILL, 0, 0, 0, in_band);
      send_at(kill, 4, t0 + 10);
      clients.push_back(kill.client_id);
      verdicts.push_back(R_ACCEPTED);
    end
    wait_sent();
    env.wait_cycles(200);
    apb_kill(by_register);
    env.wait_cycles(40);

    // Both sessions stay killed, with tokens to spare
    for (int i = 0; i < 2; i++) begin
      msg_t late_add = traffic.add(i == 0 ? in_band : by_register, 2, 0, traffic.base(2) + 60, 1);
      send_at(late_add, 4 + i, t0 + 2000);
      clients.push_back(late_add.client_id);
      verdicts.push_back(R_SESSION_KILLED);
    end
    traffic.clock_ns = t0 + 3000;
    traffic.heartbeats_all();
    wait_sent();
    finish_check("corner_kill_throttle");
    foreach (clients[i])
      expect_true(verdict_of(clients[i]) == verdicts[i],
                  $sformatf("message %0d (client %0h) verdict %0d, worked out %0d", i, clients[i],
                            verdict_of(clients[i]), verdicts[i]));
    expect_true(env.book.cancel_count[C_KILL] == 6, "kills took three orders each");
    expect_true(env.book.open_orders() == 1, "only the order of the third session left");
    check_tat('{in_band, by_register, single});
  endtask

  // --------------------------------------------------------------------------
  // Dispatch
  // --------------------------------------------------------------------------
  virtual task run(string name);
    case (name)
      "corner_fok_hidden":    corner_fok_hidden();
      "corner_order_ids":     corner_order_ids();
      "corner_kill_throttle": corner_kill_throttle();
      default:                super.run(name);
    endcase
  endtask
endclass
