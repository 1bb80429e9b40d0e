// ============================================================================
// hsm_tb_tests_session.svh : top-level tests of session protection and counters
// ============================================================================

class hsm_tb_tests_session extends hsm_tb_tests_auction;

  function new(hsm_tb_env env, bit [63:0] seed);
    super.new(env, seed);
  endfunction

  task kill_session();
    int victim = 6 * 256 + 3;
    begin_test(60);
    traffic.gap_max_ns = 10;
    for (int i = 0; i < 40; i++) traffic.send(traffic.add(victim, i % 4, i % 2, traffic.base(i % 4) + (i % 2 ? 140 : 110), 3), 6);
    traffic.send(traffic.add(6 * 256 + 4, 0, 0, traffic.base(0) + 110, 3), 6);
    traffic.send(traffic.control(6 * 256, ACTION_KILL, 0, 0, 0, victim), 6);
    traffic.send(traffic.add(victim, 0, 0, traffic.base(0) + 110, 3), 6);
    wait_sent();
    finish_check("kill_session");
    expect_true(env.book.cancel_count[C_KILL] == 40, "every order of the session cancelled");
  endtask

  // --------------------------------------------------------------------------
  // Dispatch
  // --------------------------------------------------------------------------
  virtual task run(string name);
    case (name)
      "kill_session": kill_session();
      default: super.run(name);
    endcase
  endtask
endclass
