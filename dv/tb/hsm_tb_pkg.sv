// ============================================================================
// hsm_tb_pkg.sv : testbench classes and reference model
// ============================================================================

package hsm_tb_pkg;

  `include "hsm_tb_types.svh"
  `include "hsm_tb_agents.svh"
  `include "hsm_tb_sequencer_model.svh"
  `include "hsm_tb_book_model.svh"
  `include "hsm_tb_scoreboard.svh"
  `include "hsm_tb_env.svh"
  `include "hsm_tb_traffic.svh"
  typedef class hsm_tb_tests_edges;
  `include "hsm_tb_tests.svh"
  `include "hsm_tb_tests_auction.svh"
  `include "hsm_tb_tests_session.svh"
  `include "hsm_tb_tests_corner.svh"
  `include "hsm_tb_tests_figures.svh"
  `include "hsm_tb_tests_timing.svh"
  `include "hsm_tb_tests_idle.svh"
  `include "hsm_tb_tests_implied.svh"
  `include "hsm_tb_tests_implied_figures.svh"
  `include "hsm_tb_tests_edges.svh"

endpackage
