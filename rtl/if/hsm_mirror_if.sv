// ============================================================================
// hsm_mirror_if.sv : mirror control to sequencer, ingress and merger
// ============================================================================

interface hsm_mirror_if;

  import hsm_pkg::*;

  // STANDBY as it acts on the engine: ingress ports not ready, and the
  // sequencer releases nothing
  logic                    standby;

  // Session replay of one standby record, a one-cycle strobe in the cycle
  // the record is taken by journal and router, at most every second cycle.
  // Every ingress unit sees it and the one of replay_port applies it.
  logic                    replay_valid;
  logic [      PORT_W-1:0] replay_port;
  port_entry_t             replay;

  // Pulse in the cycle a failover write is taken: every port's watermark
  // rises to the release frontier
  logic                    failover;

  // Sequence number the next release or standby record takes
  logic [       SEQ_W-1:0] next_seq;

  // Record-taken gate: while gate is set the merger starts draining
  // message s only when s < taken_seq
  logic                    gate;
  logic [       SEQ_W-1:0] taken_seq;

  // Merger finished every output beat of message finished_seq
  logic                    finished_valid;
  logic [       SEQ_W-1:0] finished_seq;

  modport mirror(
      output standby,
      output replay_valid,
      output replay_port,
      output replay,
      output failover,
      input next_seq,
      output gate,
      output taken_seq
  );

  modport sequencer(
      input standby,
      input replay_valid,
      input replay_port,
      input replay,
      output next_seq
  );

  modport ingress(
      input standby,
      input replay_valid,
      input replay_port,
      input replay,
      input failover
  );

  modport merger(input gate, input taken_seq, output finished_valid, output finished_seq);

  modport digest(input finished_valid, input finished_seq);

endinterface
