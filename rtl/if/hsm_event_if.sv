// ============================================================================
// hsm_event_if.sv : event stream from a lane or the direct path
// ============================================================================

interface hsm_event_if;

  import hsm_pkg::*;

  logic   valid;
  logic   ready;
  event_t evt;

  modport source(output valid, input ready, output evt);

  modport merger(input valid, output ready, input evt);

endinterface
