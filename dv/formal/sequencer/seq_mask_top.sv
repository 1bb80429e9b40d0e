// ============================================================================
// seq_mask_top.sv : sequencer with plain ports for the mask proof
// ============================================================================

module seq_mask_top
  import hsm_pkg::*;
(
    input logic                                  clk,
    input logic                                  rst_n,
    input logic        [     TS_W-1:0]           tod,
    input logic        [NUM_PORTS-1:0]           head_valid,
    input port_entry_t [NUM_PORTS-1:0]           head,
    input logic        [NUM_PORTS-1:0][TS_W-1:0] watermark,
    input logic        [NUM_PORTS-1:0]           active,
    input logic                                  run,
    input logic        [   HOLD_W-1:0]           hold_window,
    input logic        [    SEQ_W-1:0]           seq_base,
    input logic                                  seq_base_load,
    input logic                                  journal_ready,
    input logic                                  router_ready
);

  hsm_port_if ports[NUM_PORTS] ();
  hsm_seq_if out ();
  hsm_cfg_if cfg ();
  hsm_stat_if stat ();

  for (genvar p = 0; p < NUM_PORTS; p++) begin : g_port
    assign ports[p].head_valid = head_valid[p];
    assign ports[p].head       = head[p];
    assign ports[p].watermark  = watermark[p];
    assign ports[p].active     = active[p];
  end

  assign out.journal_ready = journal_ready;
  assign out.router_ready  = router_ready;
  assign cfg.run           = run;
  assign cfg.hold_window   = hold_window;
  assign cfg.seq_base      = seq_base;
  assign cfg.seq_base_load = seq_base_load;
  assign cfg.port_enable   = '0;

  // Mirror off
  hsm_mirror_if mirror_off ();
  assign mirror_off.standby      = 1'b0;
  assign mirror_off.replay_valid = 1'b0;
  assign mirror_off.replay_port  = '0;
  assign mirror_off.replay       = '0;

  hsm_sequencer u_sequencer (
      .clk  (clk),
      .rst_n(rst_n),
      .tod  (tod),
      .ports(ports),
      .out  (out),
      .mirror(mirror_off),
      .cfg  (cfg),
      .stat (stat)
  );

endmodule
