// ============================================================================
// hsm_pnr_journal.sv : journal writer with flat ports for layout
// ============================================================================

module hsm_pnr_journal
  import hsm_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Sequenced stream
    input  logic     in_valid,
    input  seq_msg_t in_data,
    output logic     in_journal_ready,
    input  logic     in_router_ready,

    // AXI4 write manager
    output logic [  AXI_ID_W-1:0] axi_awid,
    output logic [AXI_ADDR_W-1:0] axi_awaddr,
    output logic [           7:0] axi_awlen,
    output logic [           2:0] axi_awsize,
    output logic [           1:0] axi_awburst,
    output logic                  axi_awvalid,
    input  logic                  axi_awready,
    output logic [AXI_DATA_W-1:0] axi_wdata,
    output logic [AXI_STRB_W-1:0] axi_wstrb,
    output logic                  axi_wlast,
    output logic                  axi_wvalid,
    input  logic                  axi_wready,
    input  logic [  AXI_ID_W-1:0] axi_bid,
    input  logic [           1:0] axi_bresp,
    input  logic                  axi_bvalid,
    output logic                  axi_bready,

    // Settings and status
    input  logic                        cfg_run,
    input  logic [      AXI_ADDR_W-1:0] cfg_jrn_base,
    input  logic [JRN_PAGES_LOG2_W-1:0] cfg_jrn_pages_log2,
    input  logic [                15:0] cfg_jrn_idle_flush,
    input  logic [           SEQ_W-1:0] cfg_jrn_consumer,
    input  logic                        cfg_jrn_consumer_load,
    input  logic                        cfg_jrn_retry,
    input  logic                        cfg_journal_enable,
    output logic [           SEQ_W-1:0] cfg_jrn_committed,
    output logic                        cfg_jrn_error,
    output logic [                 3:0] cfg_jrn_failed,
    output logic                        cfg_jrn_idle
);

  hsm_seq_if in ();
  hsm_axi_wr_if axi ();
  hsm_cfg_if cfg ();

  // Sequenced stream
  assign in.valid              = in_valid;
  assign in.data               = in_data;
  assign in.router_ready       = in_router_ready;
  assign in_journal_ready      = in.journal_ready;

  // AXI4 write manager
  assign axi_awid              = axi.awid;
  assign axi_awaddr            = axi.awaddr;
  assign axi_awlen             = axi.awlen;
  assign axi_awsize            = axi.awsize;
  assign axi_awburst           = axi.awburst;
  assign axi_awvalid           = axi.awvalid;
  assign axi.awready           = axi_awready;
  assign axi_wdata             = axi.wdata;
  assign axi_wstrb             = axi.wstrb;
  assign axi_wlast             = axi.wlast;
  assign axi_wvalid            = axi.wvalid;
  assign axi.wready            = axi_wready;
  assign axi.bid               = axi_bid;
  assign axi.bresp             = axi_bresp;
  assign axi.bvalid            = axi_bvalid;
  assign axi_bready            = axi.bready;

  // Settings and status
  assign cfg.run               = cfg_run;
  assign cfg.jrn_base          = cfg_jrn_base;
  assign cfg.jrn_pages_log2    = cfg_jrn_pages_log2;
  assign cfg.jrn_idle_flush    = cfg_jrn_idle_flush;
  assign cfg.jrn_consumer      = cfg_jrn_consumer;
  assign cfg.jrn_consumer_load = cfg_jrn_consumer_load;
  assign cfg.jrn_retry         = cfg_jrn_retry;
  assign cfg.journal_enable    = cfg_journal_enable;
  assign cfg_jrn_committed     = cfg.jrn_committed;
  assign cfg_jrn_error         = cfg.jrn_error;
  assign cfg_jrn_failed        = cfg.jrn_failed;
  assign cfg_jrn_idle          = cfg.jrn_idle;

  hsm_journal u_journal (
      .clk  (clk),
      .rst_n(rst_n),
      .in   (in),
      .axi  (axi),
      .cfg  (cfg)
  );

endmodule
