// ============================================================================
// hsm_seq_if.sv : sequenced message to journal and router
// ============================================================================

interface hsm_seq_if;

  import hsm_pkg::*;

  logic     valid;
  seq_msg_t data;
  logic     journal_ready;
  logic     router_ready;

  // Both sinks take the message in the same cycle
  logic     fire;
  assign fire = valid && journal_ready && router_ready;

  modport sequencer(output valid, output data, input journal_ready, input router_ready, input fire);

  modport journal(input valid, input data, output journal_ready, input fire);

  modport router(input valid, input data, output router_ready, input fire);

endinterface
