// ============================================================================
// hsm_pnr_ingress.sv : ingress port with flat ports for layout
// ============================================================================

module hsm_pnr_ingress
  import hsm_pkg::*;
#(
    parameter  int PORT            = 0,
    localparam int SESSION_TABLE_W = SESSION_ENTRY_W + $bits(session_flags_t)
) (
    input logic            clk,
    input logic            rst_n,
    input logic [TS_W-1:0] tod,

    // Order entry, AXI4-Stream
    input  logic [BEAT_W-1:0] axis_tdata,
    input  logic              axis_tvalid,
    output logic              axis_tready,
    input  logic              axis_tlast,

    // Port head to the sequencer
    output logic                   port_head_valid,
    output port_entry_t            port_head,
    input  logic                   port_pop,
    output logic        [TS_W-1:0] port_watermark,
    output logic                   port_active,
    input  logic        [TS_W-1:0] port_frontier_ts,
    output logic                   port_queued_accepted,
    output logic                   port_queued_rejected,
    output logic                   port_queued_throttled,

    // Settings
    input logic                 cfg_run,
    input logic [NUM_PORTS-1:0] cfg_port_enable,
    input logic [    QTY_W-1:0] cfg_max_quantity,
    input logic [NUM_PORTS-1:0] cfg_kill_req,
    input logic [SESSION_W-1:0] cfg_kill_session,

    // Mirror, standby records and failover
    input logic                     mirror_standby,
    input logic                     mirror_replay_valid,
    input logic        [PORT_W-1:0] mirror_replay_port,
    input port_entry_t              mirror_replay,
    input logic                     mirror_failover,

    // Session table window
    input  logic                       table_req,
    input  logic                       table_write,
    input  logic [LOCAL_SESSION_W-1:0] table_addr,
    input  logic [SESSION_TABLE_W-1:0] table_wdata,
    output logic                       table_ack,
    output logic [SESSION_TABLE_W-1:0] table_rdata,

    // Status
    output logic kill_ack,
    output logic idle
);

  hsm_axis_if axis ();
  hsm_port_if port ();
  hsm_cfg_if cfg ();
  hsm_mirror_if mirror ();
  hsm_table_if #(
      .ADDR_W(LOCAL_SESSION_W),
      .DATA_W(SESSION_TABLE_W)
  ) session_table ();

  // Order entry
  assign axis.tdata            = axis_tdata;
  assign axis.tvalid           = axis_tvalid;
  assign axis.tlast            = axis_tlast;
  assign axis_tready           = axis.tready;

  // Port head
  assign port_head_valid       = port.head_valid;
  assign port_head             = port.head;
  assign port.pop              = port_pop;
  assign port_watermark        = port.watermark;
  assign port_active           = port.active;
  assign port.frontier_ts      = port_frontier_ts;
  assign port_queued_accepted  = port.queued_accepted;
  assign port_queued_rejected  = port.queued_rejected;
  assign port_queued_throttled = port.queued_throttled;

  // Settings
  assign cfg.run               = cfg_run;
  assign cfg.port_enable       = cfg_port_enable;
  assign cfg.max_quantity      = cfg_max_quantity;
  assign cfg.kill_req          = cfg_kill_req;
  assign cfg.kill_session      = cfg_kill_session;

  // Session table window
  assign session_table.req     = table_req;
  assign session_table.write   = table_write;
  assign session_table.addr    = table_addr;
  assign session_table.wdata   = table_wdata;
  assign table_ack             = session_table.ack;
  assign table_rdata           = session_table.rdata;

  // Mirror
  assign mirror.standby        = mirror_standby;
  assign mirror.replay_valid   = mirror_replay_valid;
  assign mirror.replay_port    = mirror_replay_port;
  assign mirror.replay         = mirror_replay;
  assign mirror.failover       = mirror_failover;

  hsm_ingress #(
      .PORT(PORT)
  ) u_ingress (
      .clk          (clk),
      .rst_n        (rst_n),
      .tod          (tod),
      .axis         (axis),
      .port         (port),
      .mirror       (mirror),
      .cfg          (cfg),
      .session_table(session_table),
      .kill_ack     (kill_ack),
      .idle         (idle)
  );

endmodule
