// ============================================================================
// hsm_port_if.sv : ingress port head and watermark to sequencer
// ============================================================================

interface hsm_port_if;

  import hsm_pkg::*;

  // Port FIFO head, shown ahead; pop takes it and the next head follows on
  // the next cycle
  logic                   head_valid;
  port_entry_t            head;
  logic                   pop;

  // Highest timestamp that has entered the FIFO stage, never decreasing
  logic        [TS_W-1:0] watermark;

  // Port takes part in ordering (enabled, or still draining its FIFO)
  logic                   active;

  // Release frontier timestamp, for raising the watermark on re-enable
  logic        [TS_W-1:0] frontier_ts;

  // Counter strobes, one cycle per message written into the port FIFO
  logic                   queued_accepted;
  logic                   queued_rejected;
  logic                   queued_throttled;

  modport ingress(
      output head_valid,
      output head,
      input pop,
      output watermark,
      output active,
      input frontier_ts,
      output queued_accepted,
      output queued_rejected,
      output queued_throttled
  );

  modport sequencer(
      input head_valid,
      input head,
      output pop,
      input watermark,
      input active,
      output frontier_ts
  );

  modport counters(input queued_accepted, input queued_rejected, input queued_throttled);

endinterface
