// ============================================================================
// hsm_tb_top.sv : testbench top around hsm_top
// ============================================================================

module hsm_tb_top #(
    parameter int NUM_LANES        = 1,
    parameter int LANE_INSTRUMENTS = 64,
    parameter int LANE_SLOTS       = 4096
);
  import hsm_tb_pkg::*;

  // One time unit a half cycle; the time of day comes from the cycle count
  logic clk = 1'b0;
  always #1 clk = ~clk;

  // ==========================================================================
  // Interfaces
  // ==========================================================================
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

  virtual hsm_tb_source_if port_vifs[PORTS];

  for (genvar p = 0; p < PORTS; p++) begin : g_port
    assign in_tdata[p]        = in_port[p].tdata;
    assign in_tvalid[p]       = in_port[p].tvalid;
    assign in_tlast[p]        = in_port[p].tlast;
    assign in_port[p].tready  = in_tready[p];
    initial port_vifs[p] = in_port[p];
  end

  // ==========================================================================
  // Engine
  // ==========================================================================
  hsm_top #(
      .NUM_LANES       (NUM_LANES),
      .LANE_INSTRUMENTS(LANE_INSTRUMENTS),
      .LANE_SLOTS      (LANE_SLOTS)
  ) dut (
      .clk        (clk),
      .rst_n      (sys.rst_n),
      .tod        (sys.tod),
      .in_tdata   (in_tdata),
      .in_tvalid  (in_tvalid),
      .in_tready  (in_tready),
      .in_tlast   (in_tlast),
      .rpt_tdata  (report_port.tdata),
      .rpt_tvalid (report_port.tvalid),
      .rpt_tready (report_port.tready),
      .rpt_tlast  (report_port.tlast),
      .md_tdata   (md_port.tdata),
      .md_tvalid  (md_port.tvalid),
      .md_tready  (md_port.tready),
      .md_tlast   (md_port.tlast),
      .mir_out_tdata    (),
      .mir_out_tuser    (),
      .mir_out_tvalid   (),
      .mir_out_tready   (1'b1),
      .mir_out_tlast    (),
      .mir_out_published(),
      .mir_in_tdata     ('0),
      .mir_in_tuser     ('0),
      .mir_in_tvalid    (1'b0),
      .mir_in_tready    (),
      .mir_in_tlast     (1'b0),
      .mir_in_published ('0),
      .jrn_awid   (journal_port.awid),
      .jrn_awaddr (journal_port.awaddr),
      .jrn_awlen  (journal_port.awlen),
      .jrn_awsize (journal_port.awsize),
      .jrn_awburst(journal_port.awburst),
      .jrn_awlock (journal_port.awlock),
      .jrn_awcache(journal_port.awcache),
      .jrn_awprot (journal_port.awprot),
      .jrn_awqos  (journal_port.awqos),
      .jrn_awvalid(journal_port.awvalid),
      .jrn_awready(journal_port.awready),
      .jrn_wdata  (journal_port.wdata),
      .jrn_wstrb  (journal_port.wstrb),
      .jrn_wlast  (journal_port.wlast),
      .jrn_wvalid (journal_port.wvalid),
      .jrn_wready (journal_port.wready),
      .jrn_bid    (journal_port.bid),
      .jrn_bresp  (journal_port.bresp),
      .jrn_bvalid (journal_port.bvalid),
      .jrn_bready (journal_port.bready),
      .apb_paddr  (apb_port.paddr),
      .apb_pprot  (apb_port.pprot),
      .apb_psel   (apb_port.psel),
      .apb_penable(apb_port.penable),
      .apb_pwrite (apb_port.pwrite),
      .apb_pwdata (apb_port.pwdata),
      .apb_pstrb  (apb_port.pstrb),
      .apb_pready (apb_port.pready),
      .apb_prdata (apb_port.prdata),
      .apb_pslverr(apb_port.pslverr)
  );

  // ==========================================================================
  // Watchdog
  // ==========================================================================
  initial begin
    automatic longint limit = 3_000_000;
    void'($value$plusargs("WATCHDOG=%d", limit));
    wait (sys.cycle > limit);
    $fatal(1, "watchdog: test still running after %0d cycles", limit);
  end

  // ==========================================================================
  // Test
  // ==========================================================================
  initial begin
    automatic string name = "smoke_types";
    bit [63:0] seed;
    hsm_tb_env env;
    hsm_tb_tests_implied_figures tests;
    int errors;

    sys.rst_n = 1'b0;
    sys.tod_offset = 64'd1_000_000_000;
    #1;
    // Under Verilator this seed comes from the generator that also fills
    // the RAM models, so a change of RAM size moves every stream there.
    // STREAM_SEED replays a stream by the value printed below.
    seed = {$urandom, $urandom};
    void'($value$plusargs("STREAM_SEED=%h", seed));
    void'($value$plusargs("TEST=%s", name));
    $display("test %s, lanes %0d, instruments %0d, slots %0d, stream seed %016h", name, NUM_LANES,
             LANE_INSTRUMENTS, LANE_SLOTS, seed);
    env = new(sys, port_vifs, report_port, md_port, journal_port, apb_port, NUM_LANES, LANE_INSTRUMENTS,
              LANE_SLOTS, seed);
    env.start();
    tests = new(env, seed);
    tests.run(name);
    errors = tests.failures;
    if (errors == 0) $display("TEST PASSED");
    else $error("TEST FAILED: %0d errors", errors);
    $finish;
  end

endmodule
