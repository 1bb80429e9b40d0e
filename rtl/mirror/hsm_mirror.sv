// ============================================================================
// hsm_mirror.sv : mirror link, record source and interval close
// ============================================================================

module hsm_mirror
  import hsm_pkg::*;
(
    input logic                       clk,
    input logic                       rst_n,
          hsm_seq_if.mirror           released,
          hsm_seq_if.sequencer        sequenced,
          hsm_mirror_if.mirror        engine,
          hsm_mirror_digest_if.mirror link,
          hsm_mirror_stream_if.source out,
          hsm_mirror_stream_if.sink   in,
          hsm_cfg_if.mirror           cfg,
          hsm_stat_if.mirror          stat
);

  // Mirror OFF only
  assign sequenced.valid        = released.valid;
  assign sequenced.data         = released.data;
  assign sequenced.key_ts       = released.key_ts;
  assign released.journal_ready = sequenced.journal_ready;
  assign released.router_ready  = sequenced.router_ready;

  assign engine.standby      = 1'b0;
  assign engine.replay_valid = 1'b0;
  assign engine.replay_port  = '0;
  assign engine.replay       = '0;
  assign engine.failover     = 1'b0;
  assign engine.gate         = 1'b0;
  assign engine.taken_seq    = '0;

  assign link.boundary_valid = 1'b0;
  assign link.boundary       = '0;
  assign link.own_ready      = 1'b1;
  assign link.received_valid = 1'b0;
  assign link.received       = '0;

  assign out.tdata  = '0;
  assign out.tuser  = '0;
  assign out.tvalid = 1'b0;
  assign out.tlast  = 1'b1;
  assign in.tready  = rst_n;

  assign cfg.mir_started    = 1'b0;
  assign cfg.mir_in_flight  = 1'b0;
  assign cfg.mir_idle_state = 1'b1;
  assign cfg.mir_link_error = 1'b0;
  assign cfg.mir_link_cause = LINK_NONE;

  assign stat.mir_record  = 1'b0;
  assign stat.mir_discard = in.tvalid && in.tready;

endmodule
