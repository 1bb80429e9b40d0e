// ============================================================================
// hsm_stat_if.sv : counter events to the register block
// ============================================================================

interface hsm_stat_if;

  import hsm_pkg::*;

  localparam int RESTING_W = $clog2(MAX_LANE_SLOTS + 1);

  // Sequencer
  logic                                released;
  logic                                late;
  logic [   PORT_W-1:0]                late_port;
  logic                                stall_journal;
  logic                                stall_router;

  // Merger, one strobe per report or update sent
  logic                                report;
  logic                                reject;
  logic [ REASON_W-1:0]                reject_reason;
  logic                                fill;
  logic                                md_update;

  // Ingress, one strobe per queued message
  logic [NUM_PORTS-1:0]                port_accepted;
  logic [NUM_PORTS-1:0]                port_rejected;
  logic [NUM_PORTS-1:0]                port_throttled;

  // Lanes, one strobe per event taken from the lane
  logic [MAX_LANES-1:0]                lane_add;
  logic [MAX_LANES-1:0]                lane_cancel;
  logic [MAX_LANES-1:0]                lane_fill;
  logic [MAX_LANES-1:0]                lane_uncross;

  // Mirror: records sent (PRIMARY) or released (STANDBY), mirror-in beats
  // discarded (OFF, or after LINK_ERROR), intervals closed, intervals
  // compared, own digests dropped at failover
  logic                                mir_record;
  logic                                mir_discard;
  logic                                mir_interval;
  logic                                mir_compared;
  logic                                mir_dropped;

  // Slots taken and not yet freed
  logic [MAX_LANES-1:0][RESTING_W-1:0] lane_resting;

  modport sequencer(
      output released,
      output late,
      output late_port,
      output stall_journal,
      output stall_router
  );

  modport merger(output report, output reject, output reject_reason, output fill, output md_update);

  modport mirror(output mir_record, output mir_discard);

  modport digest(output mir_interval, output mir_compared, output mir_dropped);

  modport csr(
      input released,
      input late,
      input late_port,
      input stall_journal,
      input stall_router,
      input report,
      input reject,
      input reject_reason,
      input fill,
      input md_update,
      input port_accepted,
      input port_rejected,
      input port_throttled,
      input lane_add,
      input lane_cancel,
      input lane_fill,
      input lane_uncross,
      input lane_resting,
      input mir_record,
      input mir_discard,
      input mir_interval,
      input mir_compared,
      input mir_dropped
  );

endinterface
