// ============================================================================
// hsm_tb_tests_auction.svh : top-level tests of the uncross
// ============================================================================

class hsm_tb_tests_auction extends hsm_tb_tests;

  function new(hsm_tb_env env, bit [63:0] seed);
    super.new(env, seed);
  endfunction

  task auction();
    int a = 2;
    int b = 1 * 256 + 2;
    env.standard_tables();
    env.config_.add_instrument(40, 0, 40, 0, 128, PHASE_PREOPEN);
    env.config_.add_instrument(41, 0, 41, 0, 128, PHASE_PREOPEN);
    begin_test(60, 8, 64, 0);
    traffic.gap_max_ns = 20;
    traffic.send(traffic.add(a, 40, 0, 130, 30), 0);
    traffic.send(traffic.add(a, 40, 0, 128, 20), 0);
    traffic.send(traffic.add(b, 40, 1, 126, 25), 1);
    traffic.send(traffic.add(b, 40, 1, 129, 40), 1);
    traffic.send(traffic.add(a, 41, 0, 100, 30), 0);
    traffic.send(traffic.add(b, 41, 1, 140, 30), 1);
    traffic.send(traffic.control(0, ACTION_PHASE, 40, 0, PHASE_OPEN), 0);
    traffic.send(traffic.control(0, ACTION_PHASE, 41, 0, PHASE_OPEN), 0);
    traffic.send(traffic.control(0, ACTION_PHASE, 41, 0, PHASE_HALTED), 0);
    traffic.send(traffic.control(0, ACTION_PHASE, 0, 1, PHASE_CLOSED), 0);
    traffic.send(traffic.control(0, ACTION_PHASE, 0, 1, PHASE_OPEN), 0);
    wait_sent();
    finish_check("auction");
  endtask

  // --------------------------------------------------------------------------
  // Dispatch
  // --------------------------------------------------------------------------
  virtual task run(string name);
    case (name)
      "auction": auction();
      default: super.run(name);
    endcase
  endtask
endclass
