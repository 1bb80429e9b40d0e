// ============================================================================
// hsm_seq_if.sv : sequenced message to journal and router
// ============================================================================

interface hsm_seq_if;

  import hsm_pkg::*;

  logic     valid;
  seq_msg_t data;
  // Ordering timestamp of the message, for the mirror record
  logic     [hsm_pkg::TS_W-1:0] key_ts;
  logic     journal_ready;
  logic     router_ready;

  // Both sinks take the message in the same cycle
  logic     fire;
  assign fire = valid && journal_ready && router_ready;

  modport sequencer(
      output valid,
      output data,
      output key_ts,
      input journal_ready,
      input router_ready,
      input fire
  );

  modport journal(input valid, input data, output journal_ready, input fire);

  modport router(input valid, input data, output router_ready, input fire);

  // The mirror between the sequencer and both sinks
  modport mirror(
      input valid,
      input data,
      input key_ts,
      output journal_ready,
      output router_ready,
      input fire
  );

endinterface
