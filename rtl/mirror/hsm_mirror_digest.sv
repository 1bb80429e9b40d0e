// ============================================================================
// hsm_mirror_digest.sv : output digests, compare and QUIET gate
// ============================================================================

module hsm_mirror_digest
  import hsm_pkg::*;
(
    input  logic                         clk,
    input  logic                         rst_n,
           hsm_mirror_if.digest          engine,
           hsm_mirror_digest_if.digest   link,
           hsm_axis_if.sink              merger_report,
           hsm_axis_if.sink              merger_md,
           hsm_axis_if.source            report,
           hsm_axis_if.source            md,
    output logic             [2*SEQ_W-1:0] published_out,
    input  logic             [2*SEQ_W-1:0] published_in,
           hsm_cfg_if.digest             cfg,
           hsm_stat_if.digest            stat
);

  // Mirror OFF only
  assign report.tdata          = merger_report.tdata;
  assign report.tvalid         = merger_report.tvalid;
  assign report.tlast          = merger_report.tlast;
  assign merger_report.tready  = report.tready;
  assign md.tdata              = merger_md.tdata;
  assign md.tvalid             = merger_md.tvalid;
  assign md.tlast              = merger_md.tlast;
  assign merger_md.tready      = md.tready;

  assign published_out = '0;

  assign link.boundary_ready = 1'b1;
  assign link.own_valid      = 1'b0;
  assign link.own            = '0;
  assign link.received_ready = 1'b1;

  assign cfg.digest_idle       = 1'b1;
  assign cfg.mir_held          = 1'b0;
  assign cfg.mir_mismatch      = '0;
  assign cfg.mir_fail_interval = '0;
  assign cfg.mir_fail_first    = '0;
  assign cfg.mir_fail_last     = '0;
  assign cfg.mir_compared_any  = 1'b0;
  assign cfg.mir_last_compared = '0;

  assign stat.mir_interval = 1'b0;
  assign stat.mir_compared = 1'b0;
  assign stat.mir_dropped  = 1'b0;

endmodule
