// ============================================================================
// hsm_tb_tests_figures.svh : top-level measurements of lane figures
// ============================================================================

class hsm_tb_tests_figures extends hsm_tb_tests_session;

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
