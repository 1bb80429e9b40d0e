// ============================================================================
// hsm_ingress_replay.sv : standby record capture and failover raise
// ============================================================================

module hsm_ingress_replay
  import hsm_pkg::*;
#(
    parameter int PORT = 0
) (
    input  logic                            clk,
    input  logic                            rst_n,
           hsm_mirror_if.ingress            mirror,
    // Decode slot
    output logic                            replay_pending,
    output msg_t                            replay_msg,
    output logic                 [TS_W-1:0] replay_key,
    output logic                            replay_token,
    output logic                            replay_kill,
    output logic                            lift,
    output logic                            failover_pending,
    // Port held not ready
    output logic                            held
);

  localparam logic [PORT_W-1:0] OWN_PORT = PORT_W'(PORT);

  // ==========================================================================
  // Declarations
  // ==========================================================================

  logic                 strobe;
  msg_t                 record;
  logic                 accepted;
  logic                 kill_type;
  logic                 own_target;
  logic                 kill_record;
  logic [          3:0] record_type;
  logic [SESSION_W-1:0] record_session;
  logic [SESSION_W-1:0] record_target;

  // ==========================================================================
  // Record capture
  // ==========================================================================

  // The strobe comes late in the cycle, from the journal and router
  // handshake, so the record is registered before it takes the decode slot.
  // Records are at least two cycles apart, so the slot is always free for it.
  assign strobe = mirror.replay_valid && (mirror.replay_port == OWN_PORT);
  assign record = mirror.replay.msg;

  // An accepted kill, in-band or injected, marks its target. Only a session
  // of this port can be the target of an accepted kill.
  assign accepted = record.verdict == RSN_NONE;
  assign kill_type = (record.msg_type == MSG_CONTROL) && (record.action == CTL_KILL_SESSION);
  assign own_target = record.order_id[SESSION_W-1-:PORT_W] == OWN_PORT;
  assign kill_record = accepted && (kill_type || mirror.replay.injected) && own_target;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      replay_pending <= 1'b0;
    end else if (replay_pending || strobe) begin
      replay_pending <= strobe;
    end
  end

  // A token was taken on the primary only by an accepted message that was
  // not injected, and then its key is its own timestamp
  always_ff @(posedge clk) begin
    if (strobe) begin
      replay_key     <= mirror.replay.key_ts;
      replay_token   <= accepted && !mirror.replay.injected;
      replay_kill    <= kill_record;
      record_type    <= record.msg_type;
      record_session <= record.session;
      record_target  <= msg_target(record);
    end
  end

  // Only the fields the session stage reads
  always_comb begin
    replay_msg                         = '0;
    replay_msg.msg_type                = record_type;
    replay_msg.session                 = record_session;
    replay_msg.order_id[SESSION_W-1:0] = record_target;
  end

  // ==========================================================================
  // Failover
  // ==========================================================================

  // The frontier raise waits for a record still in the slot
  assign lift = failover_pending && !replay_pending;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      failover_pending <= 1'b0;
    end else if (failover_pending || mirror.failover) begin
      failover_pending <= mirror.failover || !lift;
    end
  end

  // Registered hold, set the cycle after standby and kept until the
  // failover raise has taken the slot, so that no beat passes it. It also
  // covers every cycle of a pending record, because records come only in
  // standby. Only the standby level itself reaches TREADY unregistered.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      held <= 1'b0;
    end else if (held || mirror.standby || mirror.failover) begin
      held <= mirror.standby || mirror.failover || (failover_pending && !lift);
    end
  end

endmodule
