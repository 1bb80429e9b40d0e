// ============================================================================
// hsm_sweep_if.sv : matcher hand-off of an aggressor to the sweep engine
// ============================================================================

interface hsm_sweep_if;

  import hsm_pkg::*;

  // Aggressor, held by the matcher while the sweep runs
  logic                          arm;
  logic                          start;
  logic                          fok;
  // The first level reaches the limit and was read in the start cycle. A
  // sweep without it starts on implied liquidity.
  logic                          real_cross;
  logic      [LOCAL_INSTR_W-1:0] instr;
  logic                          side;
  logic      [      LEVEL_W-1:0] limit;
  logic      [      LEVEL_W-1:0] first_level;
  logic      [        QTY_W-1:0] quantity;
  logic      [              1:0] stp;
  logic      [       FIRM_W-1:0] firm;
  logic      [    SESSION_W-1:0] session;
  order_id_t                     order_id;
  logic      [  CLIENT_ID_W-1:0] client_id;
  logic      [      INSTR_W-1:0] instrument;
  logic      [      PRICE_W-1:0] base;

  // Result, valid with done
  logic                          done;
  logic      [        QTY_W-1:0] remaining;
  logic                          stopped;
  logic                          refused;

  // Events of the sweep
  logic                          emit;
  event_t                        evt;

  // The record read of this cycle is at the head of the level read before
  logic                          head_read;

  modport matcher(
      output arm,
      output start,
      output fok,
      output real_cross,
      output instr,
      output side,
      output limit,
      output first_level,
      output quantity,
      output stp,
      output firm,
      output session,
      output order_id,
      output client_id,
      output instrument,
      output base,
      input done,
      input remaining,
      input stopped,
      input refused,
      input emit,
      input evt,
      input head_read
  );

  modport sweep(
      input arm,
      input start,
      input fok,
      input real_cross,
      input instr,
      input side,
      input limit,
      input first_level,
      input quantity,
      input stp,
      input firm,
      input session,
      input order_id,
      input client_id,
      input instrument,
      input base,
      output done,
      output remaining,
      output stopped,
      output refused,
      output emit,
      output evt,
      output head_read
  );

endinterface
