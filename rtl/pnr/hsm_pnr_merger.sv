// ============================================================================
// hsm_pnr_merger.sv : output merger with flat ports for layout
// ============================================================================

module hsm_pnr_merger
  import hsm_pkg::*;
#(
    parameter int NUM_LANES        = FULL_LANES,
    parameter int EVENT_FIFO_DEPTH = 16
) (
    input logic clk,
    input logic rst_n,

    // Merger order FIFO
    input  logic         order_valid,
    output logic         order_ready,
    input  order_entry_t order_entry,

    // Direct results
    input  logic   direct_valid,
    output logic   direct_ready,
    input  event_t direct_evt,

    // Lane events
    input  logic   [NUM_LANES-1:0] lane_valid,
    output logic   [NUM_LANES-1:0] lane_ready,
    input  event_t [NUM_LANES-1:0] lane_evt,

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

    // Record-taken gate and finished messages
    input  logic             mirror_gate,
    input  logic [SEQ_W-1:0] mirror_taken_seq,
    output logic             mirror_finished_valid,
    output logic [SEQ_W-1:0] mirror_finished_seq,

    // Settings and status
    input  logic cfg_run,
    input  logic cfg_seq_base_load,
    output logic cfg_merger_idle,

    // Counter events
    output logic                stat_report,
    output logic                stat_reject,
    output logic [REASON_W-1:0] stat_reject_reason,
    output logic                stat_fill,
    output logic                stat_md_update
);

  hsm_order_if order ();
  hsm_event_if direct ();
  hsm_event_if lanes[NUM_LANES] ();
  hsm_axis_if report ();
  hsm_axis_if md ();
  hsm_cfg_if cfg ();
  hsm_stat_if stat ();

  // Merger order FIFO and direct results
  assign order.valid  = order_valid;
  assign order_ready  = order.ready;
  assign order.entry  = order_entry;
  assign direct.valid = direct_valid;
  assign direct_ready = direct.ready;
  assign direct.evt   = direct_evt;

  // Lane events
  for (genvar l = 0; l < NUM_LANES; l++) begin : g_lane
    assign lanes[l].valid = lane_valid[l];
    assign lane_ready[l]  = lanes[l].ready;
    assign lanes[l].evt   = lane_evt[l];
  end

  // Output streams
  assign report_tdata       = report.tdata;
  assign report_tvalid      = report.tvalid;
  assign report_tlast       = report.tlast;
  assign report.tready      = report_tready;
  assign md_tdata           = md.tdata;
  assign md_tvalid          = md.tvalid;
  assign md_tlast           = md.tlast;
  assign md.tready          = md_tready;

  // Settings and status
  assign cfg.run            = cfg_run;
  assign cfg.seq_base_load  = cfg_seq_base_load;
  assign cfg_merger_idle    = cfg.merger_idle;

  // Counter events
  assign stat_report        = stat.report;
  assign stat_reject        = stat.reject;
  assign stat_reject_reason = stat.reject_reason;
  assign stat_fill          = stat.fill;
  assign stat_md_update     = stat.md_update;

  // Record-taken gate and finished messages
  hsm_mirror_if mirror ();
  assign mirror.gate           = mirror_gate;
  assign mirror.taken_seq      = mirror_taken_seq;
  assign mirror_finished_valid = mirror.finished_valid;
  assign mirror_finished_seq   = mirror.finished_seq;

  hsm_out_merger #(
      .NUM_LANES       (NUM_LANES),
      .EVENT_FIFO_DEPTH(EVENT_FIFO_DEPTH)
  ) u_merger (
      .clk   (clk),
      .rst_n (rst_n),
      .order (order),
      .direct(direct),
      .lanes (lanes),
      .report(report),
      .md    (md),
      .mirror(mirror),
      .cfg   (cfg),
      .stat  (stat)
  );

endmodule
