// ============================================================================
// hsm_pnr_mirror.sv : mirror link with flat ports for layout
// ============================================================================

module hsm_pnr_mirror
  import hsm_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Released stream from the sequencer
    input  logic                released_valid,
    input  seq_msg_t            released_data,
    input  logic     [TS_W-1:0] released_key_ts,
    output logic                released_journal_ready,
    output logic                released_router_ready,

    // Sequenced stream to journal and router
    output logic                sequenced_valid,
    output seq_msg_t            sequenced_data,
    output logic     [TS_W-1:0] sequenced_key_ts,
    input  logic                sequenced_journal_ready,
    input  logic                sequenced_router_ready,

    // Standby, replay and record-taken gate
    output logic                     engine_standby,
    output logic                     engine_replay_valid,
    output logic        [PORT_W-1:0] engine_replay_port,
    output port_entry_t              engine_replay,
    output logic                     engine_failover,
    input  logic        [ SEQ_W-1:0] engine_next_seq,
    output logic                     engine_gate,
    output logic        [ SEQ_W-1:0] engine_taken_seq,

    // Boundaries and digests
    output logic          link_boundary_valid,
    input  logic          link_boundary_ready,
    output mir_boundary_t link_boundary,
    input  logic          link_own_valid,
    output logic          link_own_ready,
    input  mir_digest_t   link_own,
    output logic          link_received_valid,
    input  logic          link_received_ready,
    output mir_digest_t   link_received,

    // Mirror-out beats
    output logic [    BEAT_W-1:0] out_tdata,
    output logic [MIR_USER_W-1:0] out_tuser,
    output logic                  out_tvalid,
    input  logic                  out_tready,
    output logic                  out_tlast,

    // Mirror-in beats
    input  logic [    BEAT_W-1:0] in_tdata,
    input  logic [MIR_USER_W-1:0] in_tuser,
    input  logic                  in_tvalid,
    output logic                  in_tready,

    // Settings and status
    input  logic                           cfg_run,
    input  logic [              SEQ_W-1:0] cfg_seq_base,
    input  logic                           cfg_seq_base_load,
    input  logic [                    1:0] cfg_mir_mode,
    input  logic [MIR_INTERVAL_LOG2_W-1:0] cfg_mir_interval,
    input  logic [         MIR_IDLE_W-1:0] cfg_mir_idle,
    input  logic                           cfg_mir_failover,
    output logic                           cfg_mir_started,
    output logic                           cfg_mir_in_flight,
    output logic                           cfg_mir_idle_state,
    output logic                           cfg_mir_link_error,
    output logic [                    2:0] cfg_mir_link_cause,

    // Counter events
    output logic stat_mir_record,
    output logic stat_mir_discard
);

  hsm_seq_if released ();
  hsm_seq_if sequenced ();
  hsm_mirror_if engine ();
  hsm_mirror_digest_if link ();
  hsm_mirror_stream_if out ();
  hsm_mirror_stream_if in ();
  hsm_cfg_if cfg ();
  hsm_stat_if stat ();

  // Released and sequenced streams
  assign released.valid          = released_valid;
  assign released.data           = released_data;
  assign released.key_ts         = released_key_ts;
  assign released_journal_ready  = released.journal_ready;
  assign released_router_ready   = released.router_ready;
  assign sequenced_valid         = sequenced.valid;
  assign sequenced_data          = sequenced.data;
  assign sequenced_key_ts        = sequenced.key_ts;
  assign sequenced.journal_ready = sequenced_journal_ready;
  assign sequenced.router_ready  = sequenced_router_ready;

  // Standby, replay and record-taken gate
  assign engine_standby          = engine.standby;
  assign engine_replay_valid     = engine.replay_valid;
  assign engine_replay_port      = engine.replay_port;
  assign engine_replay           = engine.replay;
  assign engine_failover         = engine.failover;
  assign engine.next_seq         = engine_next_seq;
  assign engine_gate             = engine.gate;
  assign engine_taken_seq        = engine.taken_seq;

  // Boundaries and digests
  assign link_boundary_valid     = link.boundary_valid;
  assign link.boundary_ready     = link_boundary_ready;
  assign link_boundary           = link.boundary;
  assign link.own_valid          = link_own_valid;
  assign link_own_ready          = link.own_ready;
  assign link.own                = link_own;
  assign link_received_valid     = link.received_valid;
  assign link.received_ready     = link_received_ready;
  assign link_received           = link.received;

  // Mirror link beats
  assign out_tdata               = out.tdata;
  assign out_tuser               = out.tuser;
  assign out_tvalid              = out.tvalid;
  assign out.tready              = out_tready;
  assign out_tlast               = out.tlast;
  assign in.tdata                = in_tdata;
  assign in.tuser                = in_tuser;
  assign in.tvalid               = in_tvalid;
  assign in_tready               = in.tready;

  // Settings and status
  assign cfg.run                 = cfg_run;
  assign cfg.seq_base            = cfg_seq_base;
  assign cfg.seq_base_load       = cfg_seq_base_load;
  assign cfg.mir_mode            = cfg_mir_mode;
  assign cfg.mir_interval        = cfg_mir_interval;
  assign cfg.mir_idle            = cfg_mir_idle;
  assign cfg.mir_failover        = cfg_mir_failover;
  assign cfg_mir_started         = cfg.mir_started;
  assign cfg_mir_in_flight       = cfg.mir_in_flight;
  assign cfg_mir_idle_state      = cfg.mir_idle_state;
  assign cfg_mir_link_error      = cfg.mir_link_error;
  assign cfg_mir_link_cause      = cfg.mir_link_cause;

  // Counter events
  assign stat_mir_record         = stat.mir_record;
  assign stat_mir_discard        = stat.mir_discard;

  hsm_mirror u_mirror (
      .clk      (clk),
      .rst_n    (rst_n),
      .released (released),
      .sequenced(sequenced),
      .engine   (engine),
      .link     (link),
      .out      (out),
      .in       (in),
      .cfg      (cfg),
      .stat     (stat)
  );

endmodule
