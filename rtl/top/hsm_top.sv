// ============================================================================
// hsm_top.sv : Hongshui-ME matching engine top level
// ============================================================================

module hsm_top
  import hsm_pkg::*;
#(
    parameter int NUM_LANES        = FULL_LANES,
    parameter int LANE_INSTRUMENTS = FULL_LANE_INSTR,
    parameter int LANE_SLOTS       = FULL_LANE_SLOTS
) (
    input logic clk,
    input logic rst_n,

    // Time of day from the chip's time core, in ns
    input logic [TS_W-1:0] tod,

    // Order entry, AXI4-Stream
    input  logic [NUM_PORTS-1:0][BEAT_W-1:0] in_tdata,
    input  logic [NUM_PORTS-1:0]             in_tvalid,
    output logic [NUM_PORTS-1:0]             in_tready,
    input  logic [NUM_PORTS-1:0]             in_tlast,

    // Execution reports, AXI4-Stream
    output logic [BEAT_W-1:0] rpt_tdata,
    output logic              rpt_tvalid,
    input  logic              rpt_tready,
    output logic              rpt_tlast,

    // Market data, AXI4-Stream
    output logic [BEAT_W-1:0] md_tdata,
    output logic              md_tvalid,
    input  logic              md_tready,
    output logic              md_tlast,

    // Mirror out, AXI4-Stream, and the published beat counts (reports in
    // the low half, market data in the high half)
    output logic [    BEAT_W-1:0] mir_out_tdata,
    output logic [MIR_USER_W-1:0] mir_out_tuser,
    output logic                  mir_out_tvalid,
    input  logic                  mir_out_tready,
    output logic                  mir_out_tlast,
    output logic [   2*SEQ_W-1:0] mir_out_published,

    // Mirror in, AXI4-Stream, and the peer's published beat counts
    input  logic [    BEAT_W-1:0] mir_in_tdata,
    input  logic [MIR_USER_W-1:0] mir_in_tuser,
    input  logic                  mir_in_tvalid,
    output logic                  mir_in_tready,
    input  logic                  mir_in_tlast,
    input  logic [   2*SEQ_W-1:0] mir_in_published,

    // Journal, AXI4 write manager
    output logic [  AXI_ID_W-1:0] jrn_awid,
    output logic [AXI_ADDR_W-1:0] jrn_awaddr,
    output logic [           7:0] jrn_awlen,
    output logic [           2:0] jrn_awsize,
    output logic [           1:0] jrn_awburst,
    output logic                  jrn_awlock,
    output logic [           3:0] jrn_awcache,
    output logic [           2:0] jrn_awprot,
    output logic [           3:0] jrn_awqos,
    output logic                  jrn_awvalid,
    input  logic                  jrn_awready,
    output logic [AXI_DATA_W-1:0] jrn_wdata,
    output logic [AXI_STRB_W-1:0] jrn_wstrb,
    output logic                  jrn_wlast,
    output logic                  jrn_wvalid,
    input  logic                  jrn_wready,
    input  logic [  AXI_ID_W-1:0] jrn_bid,
    input  logic [           1:0] jrn_bresp,
    input  logic                  jrn_bvalid,
    output logic                  jrn_bready,

    // Configuration and counters, APB4
    input  logic [APB_ADDR_W-1:0] apb_paddr,
    input  logic [           2:0] apb_pprot,
    input  logic                  apb_psel,
    input  logic                  apb_penable,
    input  logic                  apb_pwrite,
    input  logic [APB_DATA_W-1:0] apb_pwdata,
    input  logic [           3:0] apb_pstrb,
    output logic                  apb_pready,
    output logic [APB_DATA_W-1:0] apb_prdata,
    output logic                  apb_pslverr
);

  localparam int SESSION_TABLE_W = SESSION_ENTRY_W + $bits(session_flags_t);
  localparam int INSTR_TABLE_W = INSTR_ENTRY_W + 1;
  localparam int RESTING_W = $clog2(LANE_SLOTS + 1);
  localparam int STAT_RESTING_W = $clog2(MAX_LANE_SLOTS + 1);

  // ==========================================================================
  // Interfaces
  // ==========================================================================

  hsm_axis_if ingress_axis[NUM_PORTS] ();
  hsm_port_if ports[NUM_PORTS] ();
  hsm_table_if #(
      .ADDR_W(LOCAL_SESSION_W),
      .DATA_W(SESSION_TABLE_W)
  ) session_tables[NUM_PORTS] ();

  hsm_seq_if released ();
  hsm_seq_if sequenced ();
  hsm_mirror_if mirror ();
  hsm_mirror_digest_if digests ();
  hsm_mirror_stream_if mirror_out ();
  hsm_mirror_stream_if mirror_in ();
  hsm_axi_wr_if journal_axi ();
  hsm_lane_cmd_if lane_cmds[NUM_LANES] ();
  hsm_lane_cmd_if lane_inputs[NUM_LANES] ();
  hsm_event_if lane_outputs[NUM_LANES] ();
  hsm_event_if lane_events[NUM_LANES] ();
  hsm_event_if direct_events ();
  hsm_order_if order ();
  hsm_axis_if merger_report_axis ();
  hsm_axis_if merger_md_axis ();
  hsm_axis_if report_axis ();
  hsm_axis_if md_axis ();
  hsm_apb_if apb ();
  hsm_cfg_if cfg ();
  hsm_stat_if stat ();
  hsm_table_if #(
      .ADDR_W(INSTR_W),
      .DATA_W(INSTR_TABLE_W)
  ) instr_table ();

  // ==========================================================================
  // Ingress ports
  // ==========================================================================

  for (genvar p = 0; p < NUM_PORTS; p++) begin : g_ingress

    logic kill_ack;
    logic idle;

    assign ingress_axis[p].tdata  = in_tdata[p];
    assign ingress_axis[p].tvalid = in_tvalid[p];
    assign ingress_axis[p].tlast  = in_tlast[p];
    assign in_tready[p]           = ingress_axis[p].tready;
    assign cfg.kill_ack[p]        = kill_ack;
    assign cfg.port_idle[p]       = idle;
    assign stat.port_accepted[p]  = ports[p].queued_accepted;
    assign stat.port_rejected[p]  = ports[p].queued_rejected;
    assign stat.port_throttled[p] = ports[p].queued_throttled;

    hsm_ingress #(
        .PORT(p)
    ) u_ingress (
        .clk          (clk),
        .rst_n        (rst_n),
        .tod          (tod),
        .axis         (ingress_axis[p]),
        .port         (ports[p]),
        .mirror       (mirror),
        .cfg          (cfg),
        .session_table(session_tables[p]),
        .kill_ack     (kill_ack),
        .idle         (idle)
    );

  end

  // ==========================================================================
  // Sequencer and journal
  // ==========================================================================

  hsm_sequencer u_sequencer (
      .clk   (clk),
      .rst_n (rst_n),
      .tod   (tod),
      .ports (ports),
      .out   (released),
      .mirror(mirror),
      .cfg   (cfg),
      .stat  (stat)
  );

  // ==========================================================================
  // Mirror link
  // ==========================================================================

  hsm_mirror u_mirror (
      .clk      (clk),
      .rst_n    (rst_n),
      .released (released),
      .sequenced(sequenced),
      .engine   (mirror),
      .link     (digests),
      .out      (mirror_out),
      .in       (mirror_in),
      .cfg      (cfg),
      .stat     (stat)
  );

  assign mir_out_tdata     = mirror_out.tdata;
  assign mir_out_tuser     = mirror_out.tuser;
  assign mir_out_tvalid    = mirror_out.tvalid;
  assign mirror_out.tready = mir_out_tready;
  assign mir_out_tlast     = mirror_out.tlast;
  assign mirror_in.tdata   = mir_in_tdata;
  assign mirror_in.tuser   = mir_in_tuser;
  assign mirror_in.tvalid  = mir_in_tvalid;
  assign mir_in_tready     = mirror_in.tready;
  assign mirror_in.tlast   = mir_in_tlast;

  hsm_journal u_journal (
      .clk  (clk),
      .rst_n(rst_n),
      .in   (sequenced),
      .axi  (journal_axi),
      .cfg  (cfg)
  );

  assign jrn_awid            = journal_axi.awid;
  assign jrn_awaddr          = journal_axi.awaddr;
  assign jrn_awlen           = journal_axi.awlen;
  assign jrn_awsize          = journal_axi.awsize;
  assign jrn_awburst         = journal_axi.awburst;
  assign jrn_awlock          = 1'b0;
  assign jrn_awcache         = 4'b0011;
  assign jrn_awprot          = 3'b000;
  assign jrn_awqos           = 4'b0000;
  assign jrn_awvalid         = journal_axi.awvalid;
  assign journal_axi.awready = jrn_awready;
  assign jrn_wdata           = journal_axi.wdata;
  assign jrn_wstrb           = journal_axi.wstrb;
  assign jrn_wlast           = journal_axi.wlast;
  assign jrn_wvalid          = journal_axi.wvalid;
  assign journal_axi.wready  = jrn_wready;
  assign journal_axi.bid     = jrn_bid;
  assign journal_axi.bresp   = jrn_bresp;
  assign journal_axi.bvalid  = jrn_bvalid;
  assign jrn_bready          = journal_axi.bready;

  // ==========================================================================
  // Router and lanes
  // ==========================================================================

  hsm_router #(
      .NUM_LANES       (NUM_LANES),
      .LANE_INSTRUMENTS(LANE_INSTRUMENTS)
  ) u_router (
      .clk        (clk),
      .rst_n      (rst_n),
      .in         (sequenced),
      .lanes      (lane_cmds),
      .order      (order),
      .direct     (direct_events),
      .instr_table(instr_table),
      .cfg        (cfg)
  );

  for (genvar l = 0; l < NUM_LANES; l++) begin : g_lane

    logic                 lane_on;
    logic                 table_write_q;
    logic [          3:0] relation_hold;
    logic                 clock_on;
    logic                 lane_clk;
    logic [RESTING_W-1:0] resting;
    logic                 taken;
    logic [          3:0] kind;

    // A disabled lane sees no command and offers no event, and its clock
    // stops. The clock still runs for a table write and the cycle after it,
    // because the ladder writes its table copy one cycle after the request,
    // and for the cycles that the implied unit takes to file a relation.
    assign lane_on  = cfg.lane_enable[l];
    assign clock_on = lane_on || lane_cmds[l].cfg_write || table_write_q ||
        lane_cmds[l].cfg_relation || (relation_hold != '0) || !rst_n;

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        table_write_q <= 1'b0;
      end else if (table_write_q != lane_cmds[l].cfg_write) begin
        table_write_q <= lane_cmds[l].cfg_write;
      end
    end

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        relation_hold <= '0;
      end else if (lane_cmds[l].cfg_relation) begin
        relation_hold <= '1;
      end else if (relation_hold != '0) begin
        relation_hold <= relation_hold - 1'b1;
      end
    end

    hsm_clock_gate u_clock_gate (
        .clk      (clk),
        .enable   (clock_on),
        .gated_clk(lane_clk)
    );

    assign lane_inputs[l].valid          = lane_cmds[l].valid && lane_on;
    assign lane_cmds[l].ready            = lane_inputs[l].ready && lane_on;
    assign lane_inputs[l].cmd            = lane_cmds[l].cmd;
    assign lane_inputs[l].cfg_write      = lane_cmds[l].cfg_write;
    assign lane_inputs[l].cfg_local      = lane_cmds[l].cfg_local;
    assign lane_inputs[l].cfg_instrument = lane_cmds[l].cfg_instrument;
    assign lane_inputs[l].cfg_base       = lane_cmds[l].cfg_base;
    assign lane_inputs[l].cfg_relation   = lane_cmds[l].cfg_relation;
    assign lane_inputs[l].cfg_rel        = lane_cmds[l].cfg_rel;

    hsm_lane #(
        .LANE            (l),
        .LANE_INSTRUMENTS(LANE_INSTRUMENTS),
        .LANE_SLOTS      (LANE_SLOTS)
    ) u_lane (
        .clk    (lane_clk),
        .rst_n  (rst_n),
        .cmd    (lane_inputs[l]),
        .events (lane_outputs[l]),
        .resting(resting)
    );

    assign lane_events[l].valid  = lane_outputs[l].valid && lane_on;
    assign lane_outputs[l].ready = lane_events[l].ready && lane_on;
    assign lane_events[l].evt    = lane_outputs[l].evt;

    // Lane counters
    assign taken                 = lane_events[l].valid && lane_events[l].ready;
    assign kind                  = lane_events[l].evt.kind;
    assign stat.lane_add[l]      = taken && (kind == EVT_ACK);
    assign stat.lane_cancel[l]   = taken && (kind == EVT_CANCELLED);
    assign stat.lane_fill[l]     = taken && ((kind == EVT_FILL) ||
                                             ((kind == EVT_IMPLIED) && lane_events[l].evt.aggressor));
    assign stat.lane_uncross[l]  = taken && (kind == EVT_AUCTION);
    assign stat.lane_resting[l]  = STAT_RESTING_W'(resting);

  end

  for (genvar l = NUM_LANES; l < MAX_LANES; l++) begin : g_no_lane
    assign stat.lane_add[l]     = 1'b0;
    assign stat.lane_cancel[l]  = 1'b0;
    assign stat.lane_fill[l]    = 1'b0;
    assign stat.lane_uncross[l] = 1'b0;
    assign stat.lane_resting[l] = '0;
  end

  // ==========================================================================
  // Output merger
  // ==========================================================================

  hsm_out_merger #(
      .NUM_LANES(NUM_LANES)
  ) u_merger (
      .clk   (clk),
      .rst_n (rst_n),
      .order (order),
      .direct(direct_events),
      .lanes (lane_events),
      .report(merger_report_axis),
      .md    (merger_md_axis),
      .mirror(mirror),
      .cfg   (cfg),
      .stat  (stat)
  );

  // Digests of both channels and the QUIET gate
  hsm_mirror_digest u_digest (
      .clk          (clk),
      .rst_n        (rst_n),
      .engine       (mirror),
      .link         (digests),
      .merger_report(merger_report_axis),
      .merger_md    (merger_md_axis),
      .report       (report_axis),
      .md           (md_axis),
      .published_out(mir_out_published),
      .published_in (mir_in_published),
      .cfg          (cfg),
      .stat         (stat)
  );

  // Channel enables
  // A beat already offered at a port stays offered until it is taken, even
  // after its enable clears, so the stream never withdraws a valid.
  logic report_open;
  logic report_waiting_q;
  logic md_open;
  logic md_waiting_q;

  assign report_open = cfg.report_enable || report_waiting_q;
  assign md_open     = cfg.md_enable || md_waiting_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      report_waiting_q <= 1'b0;
    end else if (report_waiting_q != (rpt_tvalid && !rpt_tready)) begin
      report_waiting_q <= rpt_tvalid && !rpt_tready;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      md_waiting_q <= 1'b0;
    end else if (md_waiting_q != (md_tvalid && !md_tready)) begin
      md_waiting_q <= md_tvalid && !md_tready;
    end
  end

  assign rpt_tdata          = report_axis.tdata;
  assign rpt_tvalid         = report_axis.tvalid && report_open;
  assign rpt_tlast          = report_axis.tlast;
  assign report_axis.tready = rpt_tready && report_open;
  assign md_tdata           = md_axis.tdata;
  assign md_tvalid          = md_axis.tvalid && md_open;
  assign md_tlast           = md_axis.tlast;
  assign md_axis.tready     = md_tready && md_open;

  // ==========================================================================
  // Registers
  // ==========================================================================

  assign apb.paddr          = apb_paddr;
  assign apb.pprot          = apb_pprot;
  assign apb.psel           = apb_psel;
  assign apb.penable        = apb_penable;
  assign apb.pwrite         = apb_pwrite;
  assign apb.pwdata         = apb_pwdata;
  assign apb.pstrb          = apb_pstrb;
  assign apb_pready         = apb.pready;
  assign apb_prdata         = apb.prdata;
  assign apb_pslverr        = apb.pslverr;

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
