// ============================================================================
// hsm_tb_pair_pkg.sv : pair link model, environment and tests
// ============================================================================

package hsm_tb_pair_pkg;

  import hsm_tb_pkg::*;

  `include "hsm_tb_pair_link.svh"
  `include "hsm_tb_pair_env.svh"
  `include "hsm_tb_pair_tests.svh"

endpackage
