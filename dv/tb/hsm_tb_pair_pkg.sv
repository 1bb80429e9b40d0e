// ============================================================================
// hsm_tb_pair_pkg.sv : pair link model, environment and tests
// ============================================================================

package hsm_tb_pair_pkg;

  import hsm_tb_pkg::*;

  `include "hsm_tb_pair_link.svh"
  `include "hsm_tb_pair_env.svh"
  typedef class hsm_tb_pair_tests_edges;
  `include "hsm_tb_pair_tests.svh"
  `include "hsm_tb_pair_tests_edges.svh"

endpackage
