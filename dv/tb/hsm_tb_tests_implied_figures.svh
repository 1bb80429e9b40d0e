// ============================================================================
// hsm_tb_tests_implied_figures.svh : figures of the spread mix
// ============================================================================

class hsm_tb_tests_implied_figures extends hsm_tb_tests_implied;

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
