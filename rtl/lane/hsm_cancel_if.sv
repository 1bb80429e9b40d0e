// ============================================================================
// hsm_cancel_if.sv : matcher hand-off of cancels, replaces and mass cancels
// ============================================================================

interface hsm_cancel_if;

  import hsm_pkg::*;
  import hsm_lane_pkg::*;

  // Command, held by the matcher while the engine runs
  logic                          start_order;
  logic                          start_mass;
  lane_cmd_t                     cmd;
  logic                          go;
  logic                          post_valid;

  // End of the engine's part of the command
  logic                          done;
  logic                          finish;
  logic                          quiet;

  // Events and the trailing stage request
  logic                          emit;
  event_t                        evt;
  logic                          trail_valid;
  trail_t                        trail;

  // A replace that moves goes on as an add of the same slot
  logic                          move;
  logic      [    SESSION_W-1:0] move_session;
  logic      [       FIRM_W-1:0] move_firm;
  logic                          move_side;
  logic      [        QTY_W-1:0] move_display;
  logic      [LOCAL_INSTR_W-1:0] move_instr;
  logic      [        GEN_W-1:0] move_gen;
  best_t                         move_best_own;
  best_t                         move_best_opp;

  // Implied crossing lookup of a replace, on the instrument of the command
  logic                          look_side;
  logic                          look_valid;
  logic      [      LEVEL_W-1:0] look_level;

  modport matcher(
      output start_order,
      output start_mass,
      output cmd,
      output go,
      output post_valid,
      input done,
      input finish,
      input quiet,
      input emit,
      input evt,
      input trail_valid,
      input trail,
      input move,
      input move_session,
      input move_firm,
      input move_side,
      input move_display,
      input move_instr,
      input move_gen,
      input move_best_own,
      input move_best_opp,
      input look_side,
      output look_valid,
      output look_level
  );

  modport engine(
      input start_order,
      input start_mass,
      input cmd,
      input go,
      input post_valid,
      output done,
      output finish,
      output quiet,
      output emit,
      output evt,
      output trail_valid,
      output trail,
      output move,
      output move_session,
      output move_firm,
      output move_side,
      output move_display,
      output move_instr,
      output move_gen,
      output move_best_own,
      output move_best_opp,
      output look_side,
      input look_valid,
      input look_level
  );

endinterface
