// ============================================================================
// hsm_tb_tests_implied.svh : directed and random implied spread tests
// ============================================================================

class hsm_tb_tests_implied extends hsm_tb_tests_idle;

  function new(hsm_tb_env env, bit [63:0] seed);
    super.new(env, seed);
  endfunction

  // --------------------------------------------------------------------------
  // Dispatch
  // --------------------------------------------------------------------------
  virtual task run(string name);
    case (name)
      default: super.run(name);
    endcase
  endtask
endclass
