// ============================================================================
// hsm_tb_pair_top.sv : primary and standby engines joined by a link
// ============================================================================

module hsm_tb_pair_top #(
    parameter int NUM_LANES        = 1,
    parameter int LANE_INSTRUMENTS = 64,
    parameter int LANE_SLOTS       = 4096
);
  import hsm_tb_pkg::*;
  import hsm_tb_pair_pkg::*;

  localparam int ENGINES = 2;

  // One time unit a half cycle; the time of day comes from the cycle count
  logic clk = 1'b0;
  always #1 clk = ~clk;

  // Engine 0 sends on link, engine 1 sends on back_link
  hsm_tb_pair_link_if link (.clk(clk));
  hsm_tb_pair_link_if back_link (.clk(clk));

  // ==========================================================================
  // Engines, each with its own agents and reset
  // ==========================================================================
  for (genvar e = 0; e < ENGINES; e++) begin : g_engine
    hsm_tb_system_if sys (.clk(clk));
    hsm_tb_source_if in_port[PORTS] (.clk(clk));
    hsm_tb_sink_if report_port (.clk(clk));
    hsm_tb_sink_if md_port (.clk(clk));
    hsm_tb_axi_if journal_port (.clk(clk));
    hsm_tb_apb_if apb_port (.clk(clk));

    logic [PORTS-1:0][255:0] in_tdata;
    logic [PORTS-1:0]        in_tvalid;
    logic [PORTS-1:0]        in_tready;
    logic [PORTS-1:0]        in_tlast;

    logic [255:0] mir_out_tdata;
    logic [ 82:0] mir_out_tuser;
    logic         mir_out_tvalid;
    logic         mir_out_tready;
    logic         mir_out_tlast;
    logic [127:0] mir_out_published;
    logic [255:0] mir_in_tdata;
    logic [ 82:0] mir_in_tuser;
    logic         mir_in_tvalid;
    logic         mir_in_tready;
    logic         mir_in_tlast;
    logic [127:0] mir_in_published;

    virtual hsm_tb_source_if port_vifs[PORTS];

    for (genvar p = 0; p < PORTS; p++) begin : g_port
      assign in_tdata[p]       = in_port[p].tdata;
      assign in_tvalid[p]      = in_port[p].tvalid;
      assign in_tlast[p]       = in_port[p].tlast;
      assign in_port[p].tready = in_tready[p];
      initial port_vifs[p] = in_port[p];
    end

    // Mirror wiring: out to the link this engine sends on, in from the other
    if (e == 0) begin : g_primary
      assign link.out_tdata        = mir_out_tdata;
      assign link.out_tuser        = mir_out_tuser;
      assign link.out_tvalid       = mir_out_tvalid;
      assign link.out_tlast        = mir_out_tlast;
      assign link.out_published    = mir_out_published;
      assign mir_out_tready        = link.out_tready;
      assign mir_in_tdata          = back_link.in_tdata;
      assign mir_in_tuser          = back_link.in_tuser;
      assign mir_in_tvalid         = back_link.in_tvalid;
      assign mir_in_tlast          = back_link.in_tlast;
      assign mir_in_published      = back_link.in_published;
      assign back_link.in_tready   = mir_in_tready;
    end else begin : g_standby
      assign back_link.out_tdata     = mir_out_tdata;
      assign back_link.out_tuser     = mir_out_tuser;
      assign back_link.out_tvalid    = mir_out_tvalid;
      assign back_link.out_tlast     = mir_out_tlast;
      assign back_link.out_published = mir_out_published;
      assign mir_out_tready          = back_link.out_tready;
      assign mir_in_tdata            = link.in_tdata;
      assign mir_in_tuser            = link.in_tuser;
      assign mir_in_tvalid           = link.in_tvalid;
      assign mir_in_tlast            = link.in_tlast;
      assign mir_in_published        = link.in_published;
      assign link.in_tready          = mir_in_tready;
    end

    hsm_top #(
        .NUM_LANES       (NUM_LANES),
        .LANE_INSTRUMENTS(LANE_INSTRUMENTS),
        .LANE_SLOTS      (LANE_SLOTS)
    ) dut (
        .clk              (clk),
        .rst_n            (sys.rst_n),
        .tod              (sys.tod),
        .in_tdata         (in_tdata),
        .in_tvalid        (in_tvalid),
        .in_tready        (in_tready),
        .in_tlast         (in_tlast),
        .rpt_tdata        (report_port.tdata),
        .rpt_tvalid       (report_port.tvalid),
        .rpt_tready       (report_port.tready),
        .rpt_tlast        (report_port.tlast),
        .md_tdata         (md_port.tdata),
        .md_tvalid        (md_port.tvalid),
        .md_tready        (md_port.tready),
        .md_tlast         (md_port.tlast),
        .mir_out_tdata    (mir_out_tdata),
        .mir_out_tuser    (mir_out_tuser),
        .mir_out_tvalid   (mir_out_tvalid),
        .mir_out_tready   (mir_out_tready),
        .mir_out_tlast    (mir_out_tlast),
        .mir_out_published(mir_out_published),
        .mir_in_tdata     (mir_in_tdata),
        .mir_in_tuser     (mir_in_tuser),
        .mir_in_tvalid    (mir_in_tvalid),
        .mir_in_tready    (mir_in_tready),
        .mir_in_tlast     (mir_in_tlast),
        .mir_in_published (mir_in_published),
        .jrn_awid         (journal_port.awid),
        .jrn_awaddr       (journal_port.awaddr),
        .jrn_awlen        (journal_port.awlen),
        .jrn_awsize       (journal_port.awsize),
        .jrn_awburst      (journal_port.awburst),
        .jrn_awlock       (journal_port.awlock),
        .jrn_awcache      (journal_port.awcache),
        .jrn_awprot       (journal_port.awprot),
        .jrn_awqos        (journal_port.awqos),
        .jrn_awvalid      (journal_port.awvalid),
        .jrn_awready      (journal_port.awready),
        .jrn_wdata        (journal_port.wdata),
        .jrn_wstrb        (journal_port.wstrb),
        .jrn_wlast        (journal_port.wlast),
        .jrn_wvalid       (journal_port.wvalid),
        .jrn_wready       (journal_port.wready),
        .jrn_bid          (journal_port.bid),
        .jrn_bresp        (journal_port.bresp),
        .jrn_bvalid       (journal_port.bvalid),
        .jrn_bready       (journal_port.bready),
        .apb_paddr        (apb_port.paddr),
        .apb_pprot        (apb_port.pprot),
        .apb_psel         (apb_port.psel),
        .apb_penable      (apb_port.penable),
        .apb_pwrite       (apb_port.pwrite),
        .apb_pwdata       (apb_port.pwdata),
        .apb_pstrb        (apb_port.pstrb),
        .apb_pready       (apb_port.pready),
        .apb_prdata       (apb_port.prdata),
        .apb_pslverr      (apb_port.pslverr)
    );
  end

  // ==========================================================================
  // Watchdog
  // ==========================================================================
  initial begin
    automatic longint limit = 3_000_000;
    void'($value$plusargs("WATCHDOG=%d", limit));
    wait (g_engine[0].sys.cycle > limit);
    $fatal(1, "watchdog: test still running after %0d cycles", limit);
  end

  // ==========================================================================
  // Test
  // ==========================================================================
  initial begin
    automatic string name = "pair_random";
    bit [63:0] seed;
    hsm_tb_env primary;
    hsm_tb_env standby;
    hsm_tb_pair_link forward;
    hsm_tb_pair_link backward;
    hsm_tb_pair_tests tests;
    int errors;

    g_engine[0].sys.rst_n = 1'b0;
    g_engine[1].sys.rst_n = 1'b0;
    g_engine[0].sys.tod_offset = 64'd1_000_000_000;
    g_engine[1].sys.tod_offset = 64'd1_000_000_000;
    #1;
    seed = {$urandom, $urandom};
    void'($value$plusargs("STREAM_SEED=%h", seed));
    void'($value$plusargs("TEST=%s", name));
    $display("test %s, pair, lanes %0d, instruments %0d, slots %0d, stream seed %016h", name, NUM_LANES,
             LANE_INSTRUMENTS, LANE_SLOTS, seed);
    primary = new(g_engine[0].sys, g_engine[0].port_vifs, g_engine[0].report_port, g_engine[0].md_port,
                  g_engine[0].journal_port, g_engine[0].apb_port, NUM_LANES, LANE_INSTRUMENTS, LANE_SLOTS, seed);
    standby = new(g_engine[1].sys, g_engine[1].port_vifs, g_engine[1].report_port, g_engine[1].md_port,
                  g_engine[1].journal_port, g_engine[1].apb_port, NUM_LANES, LANE_INSTRUMENTS, LANE_SLOTS,
                  seed ^ 64'h5742_4E44);
    forward = new("link", link, g_engine[0].sys, g_engine[1].sys, seed ^ 64'h4C49_4E4B);
    backward = new("back link", back_link, g_engine[1].sys, g_engine[0].sys, seed ^ 64'h4241_434B);
    backward.forward = 0;
    primary.start();
    standby.start();
    forward.start();
    backward.start();
    tests = new(primary, standby, forward, backward, seed);
    tests.run(name);
    errors = tests.failures;
    if (errors == 0) $display("TEST PASSED");
    else $error("TEST FAILED: %0d errors", errors);
    $finish;
  end

endmodule
