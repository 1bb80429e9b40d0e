// ============================================================================
// hsm_pnr_sequencer.sv : sequencer with flat ports for layout
// ============================================================================

module hsm_pnr_sequencer
  import hsm_pkg::*;
(
    input logic            clk,
    input logic            rst_n,
    input logic [TS_W-1:0] tod,

    // Port heads
    input  logic        [NUM_PORTS-1:0]           port_head_valid,
    input  port_entry_t [NUM_PORTS-1:0]           port_head,
    output logic        [NUM_PORTS-1:0]           port_pop,
    input  logic        [NUM_PORTS-1:0][TS_W-1:0] port_watermark,
    input  logic        [NUM_PORTS-1:0]           port_active,
    output logic        [NUM_PORTS-1:0][TS_W-1:0] port_frontier_ts,

    // Sequenced stream
    output logic                out_valid,
    output seq_msg_t            out_data,
    output logic     [TS_W-1:0] out_key_ts,
    input  logic                out_journal_ready,
    input  logic                out_router_ready,

    // Standby records
    input  logic                     mirror_standby,
    input  logic                     mirror_replay_valid,
    input  logic        [PORT_W-1:0] mirror_replay_port,
    input  port_entry_t              mirror_replay,
    output logic        [ SEQ_W-1:0] mirror_next_seq,

    // Settings and status
    input  logic                 cfg_run,
    input  logic [NUM_PORTS-1:0] cfg_port_enable,
    input  logic [   HOLD_W-1:0] cfg_hold_window,
    input  logic [    SEQ_W-1:0] cfg_seq_base,
    input  logic                 cfg_seq_base_load,
    output logic [    SEQ_W-1:0] cfg_next_seq,
    output logic                 cfg_seq_idle,

    // Counter events
    output logic              stat_released,
    output logic              stat_late,
    output logic [PORT_W-1:0] stat_late_port,
    output logic              stat_stall_journal,
    output logic              stat_stall_router
);

  hsm_port_if ports[NUM_PORTS] ();
  hsm_seq_if out ();
  hsm_cfg_if cfg ();
  hsm_stat_if stat ();

  // Port heads
  for (genvar p = 0; p < NUM_PORTS; p++) begin : g_port
    assign ports[p].head_valid = port_head_valid[p];
    assign ports[p].head       = port_head[p];
    assign ports[p].watermark  = port_watermark[p];
    assign ports[p].active     = port_active[p];
    assign port_pop[p]         = ports[p].pop;
    assign port_frontier_ts[p] = ports[p].frontier_ts;
  end

  // Sequenced stream
  assign out_valid          = out.valid;
  assign out_data           = out.data;
  assign out_key_ts         = out.key_ts;
  assign out.journal_ready  = out_journal_ready;
  assign out.router_ready   = out_router_ready;

  // Settings and status
  assign cfg.run            = cfg_run;
  assign cfg.port_enable    = cfg_port_enable;
  assign cfg.hold_window    = cfg_hold_window;
  assign cfg.seq_base       = cfg_seq_base;
  assign cfg.seq_base_load  = cfg_seq_base_load;
  assign cfg_next_seq       = cfg.next_seq;
  assign cfg_seq_idle       = cfg.seq_idle;

  // Counter events
  assign stat_released      = stat.released;
  assign stat_late          = stat.late;
  assign stat_late_port     = stat.late_port;
  assign stat_stall_journal = stat.stall_journal;
  assign stat_stall_router  = stat.stall_router;

  // Standby records
  hsm_mirror_if mirror ();
  assign mirror.standby      = mirror_standby;
  assign mirror.replay_valid = mirror_replay_valid;
  assign mirror.replay_port  = mirror_replay_port;
  assign mirror.replay       = mirror_replay;
  assign mirror_next_seq     = mirror.next_seq;

  hsm_sequencer u_sequencer (
      .clk(clk),
      .rst_n(rst_n),
      .tod(tod),
      .ports(ports),
      .out(out),
      .mirror(mirror),
      .cfg(cfg),
      .stat(stat)
  );

endmodule
