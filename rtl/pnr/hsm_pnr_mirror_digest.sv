// ============================================================================
// hsm_pnr_mirror_digest.sv : mirror digests with flat ports for layout
// ============================================================================

module hsm_pnr_mirror_digest
  import hsm_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Finished messages from the merger
    input logic             engine_finished_valid,
    input logic [SEQ_W-1:0] engine_finished_seq,

    // Boundaries and digests
    input  logic          link_boundary_valid,
    output logic          link_boundary_ready,
    input  mir_boundary_t link_boundary,
    output logic          link_own_valid,
    input  logic          link_own_ready,
    output mir_digest_t   link_own,
    input  logic          link_received_valid,
    output logic          link_received_ready,
    input  mir_digest_t   link_received,

    // Merger streams, AXI4-Stream
    input  logic [BEAT_W-1:0] merger_report_tdata,
    input  logic              merger_report_tvalid,
    output logic              merger_report_tready,
    input  logic              merger_report_tlast,
    input  logic [BEAT_W-1:0] merger_md_tdata,
    input  logic              merger_md_tvalid,
    output logic              merger_md_tready,
    input  logic              merger_md_tlast,

    // Execution reports, AXI4-Stream
    output logic [BEAT_W-1:0] report_tdata,
    output logic              report_tvalid,
    input  logic              report_tready,
    output logic              report_tlast,

    // Market data, AXI4-Stream
    output logic [BEAT_W-1:0] md_tdata,
    output logic              md_tvalid,
    input  logic              md_tready,
    output logic              md_tlast,

    // Published counts of both engines
    output logic [2*SEQ_W-1:0] published_out,
    input  logic [2*SEQ_W-1:0] published_in,

    // Settings and status
    input  logic [                   1:0] cfg_mir_mode,
    input  logic                          cfg_mir_quiet,
    input  logic                          cfg_mir_detach,
    input  logic                          cfg_mir_failover,
    output logic                          cfg_digest_idle,
    output logic                          cfg_mir_held,
    output logic [                   1:0] cfg_mir_mismatch,
    output logic [MIR_INTERVAL_NUM_W-1:0] cfg_mir_fail_interval,
    output logic [             SEQ_W-1:0] cfg_mir_fail_first,
    output logic [             SEQ_W-1:0] cfg_mir_fail_last,
    output logic                          cfg_mir_compared_any,
    output logic [MIR_INTERVAL_NUM_W-1:0] cfg_mir_last_compared,

    // Counter events
    output logic stat_mir_interval,
    output logic stat_mir_compared,
    output logic stat_mir_dropped
);

  hsm_mirror_if engine ();
  hsm_mirror_digest_if link ();
  hsm_axis_if merger_report ();
  hsm_axis_if merger_md ();
  hsm_axis_if report ();
  hsm_axis_if md ();
  hsm_cfg_if cfg ();
  hsm_stat_if stat ();

  // Finished messages
  assign engine.finished_valid = engine_finished_valid;
  assign engine.finished_seq   = engine_finished_seq;

  // Boundaries and digests
  assign link.boundary_valid   = link_boundary_valid;
  assign link_boundary_ready   = link.boundary_ready;
  assign link.boundary         = link_boundary;
  assign link_own_valid        = link.own_valid;
  assign link.own_ready        = link_own_ready;
  assign link_own              = link.own;
  assign link.received_valid   = link_received_valid;
  assign link_received_ready   = link.received_ready;
  assign link.received         = link_received;

  // Merger streams
  assign merger_report.tdata   = merger_report_tdata;
  assign merger_report.tvalid  = merger_report_tvalid;
  assign merger_report_tready  = merger_report.tready;
  assign merger_report.tlast   = merger_report_tlast;
  assign merger_md.tdata       = merger_md_tdata;
  assign merger_md.tvalid      = merger_md_tvalid;
  assign merger_md_tready      = merger_md.tready;
  assign merger_md.tlast       = merger_md_tlast;

  // Output streams
  assign report_tdata          = report.tdata;
  assign report_tvalid         = report.tvalid;
  assign report.tready         = report_tready;
  assign report_tlast          = report.tlast;
  assign md_tdata              = md.tdata;
  assign md_tvalid             = md.tvalid;
  assign md.tready             = md_tready;
  assign md_tlast              = md.tlast;

  // Settings and status
  assign cfg.mir_mode          = cfg_mir_mode;
  assign cfg.mir_quiet         = cfg_mir_quiet;
  assign cfg.mir_detach        = cfg_mir_detach;
  assign cfg.mir_failover      = cfg_mir_failover;
  assign cfg_digest_idle       = cfg.digest_idle;
  assign cfg_mir_held          = cfg.mir_held;
  assign cfg_mir_mismatch      = cfg.mir_mismatch;
  assign cfg_mir_fail_interval = cfg.mir_fail_interval;
  assign cfg_mir_fail_first    = cfg.mir_fail_first;
  assign cfg_mir_fail_last     = cfg.mir_fail_last;
  assign cfg_mir_compared_any  = cfg.mir_compared_any;
  assign cfg_mir_last_compared = cfg.mir_last_compared;

  // Counter events
  assign stat_mir_interval     = stat.mir_interval;
  assign stat_mir_compared     = stat.mir_compared;
  assign stat_mir_dropped      = stat.mir_dropped;

  hsm_mirror_digest u_digest (
      .clk          (clk),
      .rst_n        (rst_n),
      .engine       (engine),
      .link         (link),
      .merger_report(merger_report),
      .merger_md    (merger_md),
      .report       (report),
      .md           (md),
      .published_out(published_out),
      .published_in (published_in),
      .cfg          (cfg),
      .stat         (stat)
  );

endmodule
