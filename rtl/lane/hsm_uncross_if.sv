// ============================================================================
// hsm_uncross_if.sv : matcher hand-off of an uncross
// ============================================================================

interface hsm_uncross_if;

  import hsm_pkg::*;

  // Command, held by the matcher while the engine runs. The engine reads
  // its instrument fields only.
  logic      start;
  /* verilator lint_off UNUSEDSIGNAL */
  lane_cmd_t cmd;
  /* verilator lint_on UNUSEDSIGNAL */
  logic      go;

  // End of the uncross, one cycle
  logic      done;
  logic      quiet;

  // Events of the uncross
  logic      emit;
  event_t    evt;

  // The record read of this cycle is at the head of the level read before
  logic      head_read;

  modport matcher(
      output start,
      output cmd,
      output go,
      input done,
      input quiet,
      input emit,
      input evt,
      input head_read
  );

  modport engine(
      input start,
      input cmd,
      input go,
      output done,
      output quiet,
      output emit,
      output evt,
      output head_read
  );

endinterface
