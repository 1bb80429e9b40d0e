// ============================================================================
// hsm_tb_netlist_top.sv : hsm_top shell around the synthesized netlist
// ============================================================================

// The netlist has no parameters, so this shell takes the testbench's
// parameter overrides. They must match the size that was synthesized.
module hsm_top
  import hsm_pkg::*;
#(
    parameter int NUM_LANES        = 1,
    parameter int LANE_INSTRUMENTS = 64,
    parameter int LANE_SLOTS       = 4096
) (
    input  logic                              clk,
    input  logic                              rst_n,
    input  logic [      TS_W-1:0]             tod,
    input  logic [ NUM_PORTS-1:0][BEAT_W-1:0] in_tdata,
    input  logic [ NUM_PORTS-1:0]             in_tvalid,
    output logic [ NUM_PORTS-1:0]             in_tready,
    input  logic [ NUM_PORTS-1:0]             in_tlast,
    output logic [    BEAT_W-1:0]             rpt_tdata,
    output logic                              rpt_tvalid,
    input  logic                              rpt_tready,
    output logic                              rpt_tlast,
    output logic [    BEAT_W-1:0]             md_tdata,
    output logic                              md_tvalid,
    input  logic                              md_tready,
    output logic                              md_tlast,
    output logic [    BEAT_W-1:0]             mir_out_tdata,
    output logic [MIR_USER_W-1:0]             mir_out_tuser,
    output logic                              mir_out_tvalid,
    input  logic                              mir_out_tready,
    output logic                              mir_out_tlast,
    output logic [   2*SEQ_W-1:0]             mir_out_published,
    input  logic [    BEAT_W-1:0]             mir_in_tdata,
    input  logic [MIR_USER_W-1:0]             mir_in_tuser,
    input  logic                              mir_in_tvalid,
    output logic                              mir_in_tready,
    input  logic                              mir_in_tlast,
    input  logic [   2*SEQ_W-1:0]             mir_in_published,
    output logic [  AXI_ID_W-1:0]             jrn_awid,
    output logic [AXI_ADDR_W-1:0]             jrn_awaddr,
    output logic [           7:0]             jrn_awlen,
    output logic [           2:0]             jrn_awsize,
    output logic [           1:0]             jrn_awburst,
    output logic                              jrn_awlock,
    output logic [           3:0]             jrn_awcache,
    output logic [           2:0]             jrn_awprot,
    output logic [           3:0]             jrn_awqos,
    output logic                              jrn_awvalid,
    input  logic                              jrn_awready,
    output logic [AXI_DATA_W-1:0]             jrn_wdata,
    output logic [AXI_STRB_W-1:0]             jrn_wstrb,
    output logic                              jrn_wlast,
    output logic                              jrn_wvalid,
    input  logic                              jrn_wready,
    input  logic [  AXI_ID_W-1:0]             jrn_bid,
    input  logic [           1:0]             jrn_bresp,
    input  logic                              jrn_bvalid,
    output logic                              jrn_bready,
    input  logic [APB_ADDR_W-1:0]             apb_paddr,
    input  logic [           2:0]             apb_pprot,
    input  logic                              apb_psel,
    input  logic                              apb_penable,
    input  logic                              apb_pwrite,
    input  logic [APB_DATA_W-1:0]             apb_pwdata,
    input  logic [           3:0]             apb_pstrb,
    output logic                              apb_pready,
    output logic [APB_DATA_W-1:0]             apb_prdata,
    output logic                              apb_pslverr
);

  hsm_top_netlist u_netlist (
      .clk        (clk),
      .rst_n      (rst_n),
      .tod        (tod),
      .in_tdata   (in_tdata),
      .in_tvalid  (in_tvalid),
      .in_tready  (in_tready),
      .in_tlast   (in_tlast),
      .rpt_tdata  (rpt_tdata),
      .rpt_tvalid (rpt_tvalid),
      .rpt_tready (rpt_tready),
      .rpt_tlast  (rpt_tlast),
      .md_tdata   (md_tdata),
      .md_tvalid  (md_tvalid),
      .md_tready  (md_tready),
      .md_tlast   (md_tlast),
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
      .jrn_awid   (jrn_awid),
      .jrn_awaddr (jrn_awaddr),
      .jrn_awlen  (jrn_awlen),
      .jrn_awsize (jrn_awsize),
      .jrn_awburst(jrn_awburst),
      .jrn_awlock (jrn_awlock),
      .jrn_awcache(jrn_awcache),
      .jrn_awprot (jrn_awprot),
      .jrn_awqos  (jrn_awqos),
      .jrn_awvalid(jrn_awvalid),
      .jrn_awready(jrn_awready),
      .jrn_wdata  (jrn_wdata),
      .jrn_wstrb  (jrn_wstrb),
      .jrn_wlast  (jrn_wlast),
      .jrn_wvalid (jrn_wvalid),
      .jrn_wready (jrn_wready),
      .jrn_bid    (jrn_bid),
      .jrn_bresp  (jrn_bresp),
      .jrn_bvalid (jrn_bvalid),
      .jrn_bready (jrn_bready),
      .apb_paddr  (apb_paddr),
      .apb_pprot  (apb_pprot),
      .apb_psel   (apb_psel),
      .apb_penable(apb_penable),
      .apb_pwrite (apb_pwrite),
      .apb_pwdata (apb_pwdata),
      .apb_pstrb  (apb_pstrb),
      .apb_pready (apb_pready),
      .apb_prdata (apb_prdata),
      .apb_pslverr(apb_pslverr)
  );

  logic unused_size;
  assign unused_size = ^{NUM_LANES, LANE_INSTRUMENTS, LANE_SLOTS};

  // ==========================================================================
  // Control outputs after reset
  // ==========================================================================
  // The netlist starts from unknown values. With +CONTROL_KNOWN, every
  // one-bit control output must be 0 or 1 at each edge where rst_n is
  // sampled high, which starts with the first cycle after reset ends.
  localparam int CONTROL_W = NUM_PORTS + 14;

  logic [CONTROL_W-1:0] control_outputs;
  bit                   control_check;

  initial control_check = $test$plusargs("CONTROL_KNOWN");

  assign control_outputs = {
    in_tready,
    rpt_tvalid,
    rpt_tlast,
    md_tvalid,
    md_tlast,
    mir_out_tvalid,
    mir_out_tlast,
    mir_in_tready,
    jrn_awlock,
    jrn_awvalid,
    jrn_wlast,
    jrn_wvalid,
    jrn_bready,
    apb_pready,
    apb_pslverr
  };

  a_control_known :
  assert property (@(posedge clk) control_check && rst_n === 1'b1 |-> !$isunknown(control_outputs))
  else $error("control output unknown after reset: %b", control_outputs);

  // Cycle count of the run
  longint cycles = 0;
  longint checked_cycles = 0;

  always @(posedge clk) begin
    cycles <= cycles + 1;
    if (control_check && rst_n === 1'b1) checked_cycles <= checked_cycles + 1;
  end

  final $display("netlist: %0d cycles, control outputs checked in %0d", cycles, checked_cycles);

endmodule
