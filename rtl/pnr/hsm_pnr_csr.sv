// ============================================================================
// hsm_pnr_csr.sv : register block with flat ports for layout
// ============================================================================

module hsm_pnr_csr
  import hsm_pkg::*;
#(
    parameter  int NUM_LANES       = FULL_LANES,
    parameter  int LANE_SLOTS      = FULL_LANE_SLOTS,
    localparam int SESSION_TABLE_W = SESSION_ENTRY_W + $bits(session_flags_t),
    localparam int INSTR_TABLE_W   = INSTR_ENTRY_W + 1,
    localparam int RESTING_W       = $clog2(MAX_LANE_SLOTS + 1)
) (
    input logic clk,
    input logic rst_n,

    // APB4 completer
    input  logic [APB_ADDR_W-1:0] apb_paddr,
    input  logic [           2:0] apb_pprot,
    input  logic                  apb_psel,
    input  logic                  apb_penable,
    input  logic                  apb_pwrite,
    input  logic [APB_DATA_W-1:0] apb_pwdata,
    input  logic [           3:0] apb_pstrb,
    output logic                  apb_pready,
    output logic [APB_DATA_W-1:0] apb_prdata,
    output logic                  apb_pslverr,

    // Settings
    output logic                        cfg_run,
    output logic [       NUM_PORTS-1:0] cfg_port_enable,
    output logic [       MAX_LANES-1:0] cfg_lane_enable,
    output logic [          HOLD_W-1:0] cfg_hold_window,
    output logic [           SEQ_W-1:0] cfg_seq_base,
    output logic                        cfg_seq_base_load,
    output logic [           QTY_W-1:0] cfg_max_quantity,
    output logic [      AXI_ADDR_W-1:0] cfg_jrn_base,
    output logic [JRN_PAGES_LOG2_W-1:0] cfg_jrn_pages_log2,
    output logic [                15:0] cfg_jrn_idle_flush,
    output logic [           SEQ_W-1:0] cfg_jrn_consumer,
    output logic                        cfg_jrn_consumer_load,
    output logic                        cfg_jrn_retry,
    output logic [       NUM_PORTS-1:0] cfg_kill_req,
    output logic [       SESSION_W-1:0] cfg_kill_session,
    output logic                        cfg_journal_enable,
    output logic                        cfg_report_enable,
    output logic                        cfg_md_enable,

    // Mirror settings
    output logic [                    1:0] cfg_mir_mode,
    output logic                           cfg_mir_quiet,
    output logic [MIR_INTERVAL_LOG2_W-1:0] cfg_mir_interval,
    output logic [         MIR_IDLE_W-1:0] cfg_mir_idle,
    output logic                           cfg_mir_detach,
    output logic                           cfg_mir_failover,

    // Status
    input logic [NUM_PORTS-1:0] cfg_kill_ack,
    input logic [NUM_PORTS-1:0] cfg_port_idle,
    input logic [    SEQ_W-1:0] cfg_next_seq,
    input logic                 cfg_seq_idle,
    input logic [    SEQ_W-1:0] cfg_jrn_committed,
    input logic                 cfg_jrn_error,
    input logic [          3:0] cfg_jrn_failed,
    input logic                 cfg_jrn_idle,
    input logic                 cfg_router_idle,
    input logic                 cfg_merger_idle,
    input logic [          3:0] cfg_instr_status,

    // Mirror status
    input logic                          cfg_mir_started,
    input logic                          cfg_mir_in_flight,
    input logic                          cfg_mir_idle_state,
    input logic                          cfg_mir_link_error,
    input logic [                   2:0] cfg_mir_link_cause,
    input logic                          cfg_digest_idle,
    input logic                          cfg_mir_held,
    input logic [                   1:0] cfg_mir_mismatch,
    input logic [MIR_INTERVAL_NUM_W-1:0] cfg_mir_fail_interval,
    input logic [             SEQ_W-1:0] cfg_mir_fail_first,
    input logic [             SEQ_W-1:0] cfg_mir_fail_last,
    input logic                          cfg_mir_compared_any,
    input logic [MIR_INTERVAL_NUM_W-1:0] cfg_mir_last_compared,

    // Session table windows, one per port
    output logic [NUM_PORTS-1:0]                      session_req,
    output logic [NUM_PORTS-1:0]                      session_write,
    output logic [NUM_PORTS-1:0][LOCAL_SESSION_W-1:0] session_addr,
    output logic [NUM_PORTS-1:0][SESSION_TABLE_W-1:0] session_wdata,
    input  logic [NUM_PORTS-1:0]                      session_ack,
    input  logic [NUM_PORTS-1:0][SESSION_TABLE_W-1:0] session_rdata,

    // Instrument table window
    output logic                     instr_req,
    output logic                     instr_write,
    output logic [      INSTR_W-1:0] instr_addr,
    output logic [INSTR_TABLE_W-1:0] instr_wdata,
    input  logic                     instr_ack,
    input  logic [INSTR_TABLE_W-1:0] instr_rdata,

    // Counter events
    input logic                                stat_released,
    input logic                                stat_late,
    input logic [   PORT_W-1:0]                stat_late_port,
    input logic                                stat_stall_journal,
    input logic                                stat_stall_router,
    input logic                                stat_report,
    input logic                                stat_reject,
    input logic [ REASON_W-1:0]                stat_reject_reason,
    input logic                                stat_fill,
    input logic                                stat_md_update,
    input logic [NUM_PORTS-1:0]                stat_port_accepted,
    input logic [NUM_PORTS-1:0]                stat_port_rejected,
    input logic [NUM_PORTS-1:0]                stat_port_throttled,
    input logic [MAX_LANES-1:0]                stat_lane_add,
    input logic [MAX_LANES-1:0]                stat_lane_cancel,
    input logic [MAX_LANES-1:0]                stat_lane_fill,
    input logic [MAX_LANES-1:0]                stat_lane_uncross,
    input logic [MAX_LANES-1:0][RESTING_W-1:0] stat_lane_resting,
    input logic                                stat_mir_record,
    input logic                                stat_mir_discard,
    input logic                                stat_mir_interval,
    input logic                                stat_mir_compared,
    input logic                                stat_mir_dropped
);

  hsm_apb_if apb ();
  hsm_cfg_if cfg ();
  hsm_stat_if stat ();
  hsm_table_if #(
      .ADDR_W(LOCAL_SESSION_W),
      .DATA_W(SESSION_TABLE_W)
  ) session_tables[NUM_PORTS] ();
  hsm_table_if #(
      .ADDR_W(INSTR_W),
      .DATA_W(INSTR_TABLE_W)
  ) instr_table ();

  // APB4 completer
  assign apb.paddr             = apb_paddr;
  assign apb.pprot             = apb_pprot;
  assign apb.psel              = apb_psel;
  assign apb.penable           = apb_penable;
  assign apb.pwrite            = apb_pwrite;
  assign apb.pwdata            = apb_pwdata;
  assign apb.pstrb             = apb_pstrb;
  assign apb_pready            = apb.pready;
  assign apb_prdata            = apb.prdata;
  assign apb_pslverr           = apb.pslverr;

  // Settings
  assign cfg_run               = cfg.run;
  assign cfg_port_enable       = cfg.port_enable;
  assign cfg_lane_enable       = cfg.lane_enable;
  assign cfg_hold_window       = cfg.hold_window;
  assign cfg_seq_base          = cfg.seq_base;
  assign cfg_seq_base_load     = cfg.seq_base_load;
  assign cfg_max_quantity      = cfg.max_quantity;
  assign cfg_jrn_base          = cfg.jrn_base;
  assign cfg_jrn_pages_log2    = cfg.jrn_pages_log2;
  assign cfg_jrn_idle_flush    = cfg.jrn_idle_flush;
  assign cfg_jrn_consumer      = cfg.jrn_consumer;
  assign cfg_jrn_consumer_load = cfg.jrn_consumer_load;
  assign cfg_jrn_retry         = cfg.jrn_retry;
  assign cfg_kill_req          = cfg.kill_req;
  assign cfg_kill_session      = cfg.kill_session;
  assign cfg_journal_enable    = cfg.journal_enable;
  assign cfg_report_enable     = cfg.report_enable;
  assign cfg_md_enable         = cfg.md_enable;
  assign cfg_mir_mode          = cfg.mir_mode;
  assign cfg_mir_quiet         = cfg.mir_quiet;
  assign cfg_mir_interval      = cfg.mir_interval;
  assign cfg_mir_idle          = cfg.mir_idle;
  assign cfg_mir_detach        = cfg.mir_detach;
  assign cfg_mir_failover      = cfg.mir_failover;

  // Status
  assign cfg.kill_ack          = cfg_kill_ack;
  assign cfg.port_idle         = cfg_port_idle;
  assign cfg.next_seq          = cfg_next_seq;
  assign cfg.seq_idle          = cfg_seq_idle;
  assign cfg.jrn_committed     = cfg_jrn_committed;
  assign cfg.jrn_error         = cfg_jrn_error;
  assign cfg.jrn_failed        = cfg_jrn_failed;
  assign cfg.jrn_idle          = cfg_jrn_idle;
  assign cfg.router_idle       = cfg_router_idle;
  assign cfg.merger_idle       = cfg_merger_idle;
  assign cfg.instr_status      = cfg_instr_status;
  assign cfg.mir_started       = cfg_mir_started;
  assign cfg.mir_in_flight     = cfg_mir_in_flight;
  assign cfg.mir_idle_state    = cfg_mir_idle_state;
  assign cfg.mir_link_error    = cfg_mir_link_error;
  assign cfg.mir_link_cause    = cfg_mir_link_cause;
  assign cfg.digest_idle       = cfg_digest_idle;
  assign cfg.mir_held          = cfg_mir_held;
  assign cfg.mir_mismatch      = cfg_mir_mismatch;
  assign cfg.mir_fail_interval = cfg_mir_fail_interval;
  assign cfg.mir_fail_first    = cfg_mir_fail_first;
  assign cfg.mir_fail_last     = cfg_mir_fail_last;
  assign cfg.mir_compared_any  = cfg_mir_compared_any;
  assign cfg.mir_last_compared = cfg_mir_last_compared;

  // Session table windows
  for (genvar p = 0; p < NUM_PORTS; p++) begin : g_session
    assign session_req[p]          = session_tables[p].req;
    assign session_write[p]        = session_tables[p].write;
    assign session_addr[p]         = session_tables[p].addr;
    assign session_wdata[p]        = session_tables[p].wdata;
    assign session_tables[p].ack   = session_ack[p];
    assign session_tables[p].rdata = session_rdata[p];
  end

  // Instrument table window
  assign instr_req           = instr_table.req;
  assign instr_write         = instr_table.write;
  assign instr_addr          = instr_table.addr;
  assign instr_wdata         = instr_table.wdata;
  assign instr_table.ack     = instr_ack;
  assign instr_table.rdata   = instr_rdata;

  // Counter events
  assign stat.released       = stat_released;
  assign stat.late           = stat_late;
  assign stat.late_port      = stat_late_port;
  assign stat.stall_journal  = stat_stall_journal;
  assign stat.stall_router   = stat_stall_router;
  assign stat.report         = stat_report;
  assign stat.reject         = stat_reject;
  assign stat.reject_reason  = stat_reject_reason;
  assign stat.fill           = stat_fill;
  assign stat.md_update      = stat_md_update;
  assign stat.port_accepted  = stat_port_accepted;
  assign stat.port_rejected  = stat_port_rejected;
  assign stat.port_throttled = stat_port_throttled;
  assign stat.lane_add       = stat_lane_add;
  assign stat.lane_cancel    = stat_lane_cancel;
  assign stat.lane_fill      = stat_lane_fill;
  assign stat.lane_uncross   = stat_lane_uncross;
  assign stat.lane_resting   = stat_lane_resting;
  assign stat.mir_record     = stat_mir_record;
  assign stat.mir_discard    = stat_mir_discard;
  assign stat.mir_interval   = stat_mir_interval;
  assign stat.mir_compared   = stat_mir_compared;
  assign stat.mir_dropped    = stat_mir_dropped;

  hsm_csr #(
      .NUM_LANES (NUM_LANES),
      .LANE_SLOTS(LANE_SLOTS)
  ) u_csr (
      .clk           (clk),
      .rst_n         (rst_n),
      .apb           (apb),
      .cfg           (cfg),
      .session_tables(session_tables),
      .instr_table   (instr_table),
      .stat          (stat)
  );

endmodule
