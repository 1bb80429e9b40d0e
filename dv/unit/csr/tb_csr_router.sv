// ============================================================================
// tb_csr_router.sv : instrument window through registers and router
// ============================================================================

module tb_csr_router;

  import hsm_pkg::*;

  localparam int SESS_TABLE_W = SESSION_ENTRY_W + 3;
  localparam int INSTR_TABLE_W = INSTR_ENTRY_W + 1;

  // Register offsets
  localparam int CTRL = 'h004;
  localparam int LANE_ENABLE = 'h010;
  localparam int INSTR_INDEX = 'h0A0;
  localparam int INSTR_BASE = 'h0A4;
  localparam int INSTR_REF = 'h0A8;
  localparam int INSTR_INFO = 'h0AC;
  localparam int INSTR_CMD = 'h0B0;
  localparam int INSTR_LEGS = 'h0B4;
  localparam int INSTR_STATUS = 'h0B8;

  logic clk = 1'b0;
  logic rst_n = 1'b0;

  always #1 clk = !clk;

  // ==========================================================================
  // Interfaces and design
  // ==========================================================================

  hsm_apb_if apb ();
  hsm_cfg_if cfg ();
  hsm_stat_if stat ();
  hsm_seq_if sequenced ();
  hsm_lane_cmd_if lanes[1] ();
  hsm_order_if order ();
  hsm_event_if direct ();
  hsm_table_if #(
      .ADDR_W(LOCAL_SESSION_W),
      .DATA_W(SESS_TABLE_W)
  ) session_tables[NUM_PORTS] ();
  hsm_table_if #(
      .ADDR_W(INSTR_W),
      .DATA_W(INSTR_TABLE_W)
  ) instr_table ();

  hsm_csr #(
      .NUM_LANES (1),
      .LANE_SLOTS(PNR_LANE_SLOTS)
  ) u_csr (
      .clk           (clk),
      .rst_n         (rst_n),
      .apb           (apb),
      .cfg           (cfg),
      .session_tables(session_tables),
      .instr_table   (instr_table),
      .stat          (stat)
  );

  hsm_router #(
      .NUM_LANES       (1),
      .LANE_INSTRUMENTS(PNR_LANE_INSTR)
  ) u_router (
      .clk        (clk),
      .rst_n      (rst_n),
      .in         (sequenced),
      .lanes      (lanes),
      .order      (order),
      .direct     (direct),
      .instr_table(instr_table),
      .cfg        (cfg)
  );

  // Idle units around the two
  for (genvar p = 0; p < NUM_PORTS; p++) begin : g_session
    assign session_tables[p].ack   = session_tables[p].req;
    assign session_tables[p].rdata = '0;
  end

  initial begin
    cfg.kill_ack            = '0;
    cfg.port_idle           = '1;
    cfg.next_seq            = '0;
    cfg.seq_idle            = 1'b1;
    cfg.jrn_committed       = '0;
    cfg.jrn_error           = 1'b0;
    cfg.jrn_failed          = '0;
    cfg.jrn_idle            = 1'b1;
    cfg.merger_idle         = 1'b1;
    cfg.mir_started         = 1'b0;
    cfg.mir_in_flight       = 1'b0;
    cfg.mir_idle_state      = 1'b1;
    cfg.mir_link_error      = 1'b0;
    cfg.mir_link_cause      = '0;
    cfg.digest_idle         = 1'b1;
    cfg.mir_held            = 1'b0;
    cfg.mir_mismatch        = '0;
    cfg.mir_fail_interval   = '0;
    cfg.mir_fail_first      = '0;
    cfg.mir_fail_last       = '0;
    cfg.mir_compared_any    = 1'b0;
    cfg.mir_last_compared   = '0;
    stat.released           = 1'b0;
    stat.late               = 1'b0;
    stat.late_port          = '0;
    stat.stall_journal      = 1'b0;
    stat.stall_router       = 1'b0;
    stat.report             = 1'b0;
    stat.reject             = 1'b0;
    stat.reject_reason      = '0;
    stat.fill               = 1'b0;
    stat.md_update          = 1'b0;
    stat.port_accepted      = '0;
    stat.port_rejected      = '0;
    stat.port_throttled     = '0;
    stat.lane_add           = '0;
    stat.lane_cancel        = '0;
    stat.lane_fill          = '0;
    stat.lane_uncross       = '0;
    stat.lane_resting       = '0;
    stat.mir_record         = 1'b0;
    stat.mir_discard        = 1'b0;
    stat.mir_interval       = 1'b0;
    stat.mir_compared       = 1'b0;
    stat.mir_dropped        = 1'b0;
    sequenced.valid         = 1'b0;
    sequenced.data          = '0;
    sequenced.journal_ready = 1'b1;
    lanes[0].ready          = 1'b1;
    order.ready             = 1'b1;
    direct.ready            = 1'b1;
  end

  // ==========================================================================
  // APB requester and checks
  // ==========================================================================

  int            errors;
  int            last_wait;
  relation_cfg_t relations [$];

  always @(posedge clk) begin
    if (rst_n && lanes[0].cfg_relation) relations.push_back(lanes[0].cfg_rel);
  end

  task automatic apb_access(input logic write, input int addr, input logic [31:0] wdata,
                            output logic [31:0] rdata, output logic error);
    @(negedge clk);
    apb.psel    = 1'b1;
    apb.penable = 1'b0;
    apb.pwrite  = write;
    apb.paddr   = APB_ADDR_W'(addr);
    apb.pwdata  = wdata;
    apb.pstrb   = 4'hF;
    @(negedge clk);
    apb.penable = 1'b1;
    last_wait   = 0;
    @(posedge clk);
    while (!apb.pready) begin
      last_wait++;
      @(posedge clk);
    end
    rdata = apb.prdata;
    error = apb.pslverr;
    @(negedge clk);
    apb.psel    = 1'b0;
    apb.penable = 1'b0;
  endtask

  task automatic write_reg(int addr, logic [31:0] data);
    logic [31:0] rdata;
    logic        error;
    apb_access(1'b1, addr, data, rdata, error);
    if (error !== 1'b0) begin
      $error("write %03h gave PSLVERR", addr);
      errors++;
    end
  endtask

  task automatic expect_reg(int addr, logic [31:0] want, string what);
    logic [31:0] rdata;
    logic        error;
    apb_access(1'b0, addr, '0, rdata, error);
    if (rdata !== want) begin
      $error("%s: read %03h gave %08h, expected %08h", what, addr, rdata, want);
      errors++;
    end
  endtask

  // One instrument entry through the window, then INSTR_CMD of 2 with the
  // wait states, PSLVERR and INSTR_STATUS expected
  task automatic write_entry(int index, int lane, int phase, logic configured, logic spread,
                             int front, int back, int base, int want_wait, int want_status);
    logic [31:0] rdata;
    logic        error;
    write_reg(INSTR_INDEX, index);
    write_reg(INSTR_BASE, base);
    write_reg(INSTR_REF, base + 7);
    write_reg(INSTR_INFO, {18'd0, spread, configured, 2'(phase), 8'(index), 2'(lane)});
    write_reg(INSTR_LEGS, {6'd0, 10'(back), 6'd0, 10'(front)});
    apb_access(1'b1, INSTR_CMD, 32'd2, rdata, error);
    if (last_wait != want_wait || error !== (want_status != 0)) begin
      $error("instrument %0d write took %0d wait states with PSLVERR %b, expected %0d and %b",
             index, last_wait, error, want_wait, want_status != 0);
      errors++;
    end
    expect_reg(INSTR_STATUS, want_status, $sformatf("instrument %0d outcome", index));
  endtask

  // INSTR_CMD of 1, then INFO link valid and kind bits and INSTR_LEGS
  task automatic read_links(int index, logic [2:0] want_info, int link0, int link1);
    logic [31:0] rdata;
    logic        error;
    write_reg(INSTR_INDEX, index);
    apb_access(1'b1, INSTR_CMD, 32'd1, rdata, error);
    if (last_wait != 2) begin
      $error("instrument %0d read took %0d wait states, expected 2", index, last_wait);
      errors++;
    end
    apb_access(1'b0, INSTR_INFO, '0, rdata, error);
    if (rdata[15:13] !== want_info) begin
      $error("instrument %0d INSTR_INFO[15:13] %b, expected %b", index, rdata[15:13], want_info);
      errors++;
    end
    expect_reg(INSTR_LEGS, {6'd0, 10'(link1), 6'd0, 10'(link0)}, $sformatf(
               "instrument %0d links", index));
  endtask

  task automatic expect_relation(logic add, int spread, int front, int back, int spread_base,
                                 int front_base, int back_base, int offset);
    relation_cfg_t got;
    repeat (4) @(posedge clk);
    if (relations.size() != 1) begin
      $error("%0d relation writes, expected 1", relations.size());
      errors++;
      relations.delete();
      return;
    end
    got = relations.pop_front();
    if (got.add !== add || got.spread !== 10'(spread) || got.front !== 10'(front) ||
        got.back !== 10'(back) || got.spread_local !== 8'(spread) ||
        got.front_local !== 8'(front) || got.back_local !== 8'(back) ||
        got.spread_base !== 32'(spread_base) || got.front_base !== 32'(front_base) ||
        got.back_base !== 32'(back_base) || got.offset !== 12'(offset)) begin
      $error("relation write %p", got);
      errors++;
    end
  endtask

  // ==========================================================================
  // Test
  // ==========================================================================

  initial begin
    logic [31:0] rdata;
    logic        error;
    errors      = 0;
    apb.psel    = 1'b0;
    apb.penable = 1'b0;
    apb.pwrite  = 1'b0;
    apb.paddr   = '0;
    apb.pwdata  = '0;
    apb.pstrb   = '0;
    apb.pprot   = '0;
    repeat (4) @(negedge clk);
    rst_n = 1'b1;
    write_reg(LANE_ENABLE, 1);

    // Outrights in no relation keep 2 wait states
    write_entry(10, 0, PHASE_PREOPEN, 1'b1, 1'b0, 0, 0, 1000, 2, TBL_OK);
    write_entry(11, 0, PHASE_PREOPEN, 1'b1, 1'b0, 0, 0, 900, 2, TBL_OK);
    write_entry(12, 0, PHASE_PREOPEN, 1'b1, 1'b0, 0, 0, 2000, 2, TBL_OK);

    // Spread 20 on legs 10 and 11, offset 1000 - 900 + 50
    write_entry(20, 0, PHASE_PREOPEN, 1'b1, 1'b1, 10, 11, -50, 10, TBL_OK);
    expect_relation(1'b1, 20, 10, 11, -50, 1000, 900, 150);
    read_links(10, 3'b010, 20, 0);
    read_links(11, 3'b010, 20, 0);
    read_links(20, 3'b111, 10, 11);

    // Refusals take the same time and change nothing
    write_entry(10, 0, PHASE_PREOPEN, 1'b1, 1'b0, 0, 0, 1001, 10, TBL_LOCKED);
    write_entry(21, 0, PHASE_PREOPEN, 1'b1, 1'b1, 12, 12, 0, 10, TBL_LEGS);
    write_entry(21, 0, PHASE_OPEN, 1'b1, 1'b1, 12, 10, 0, 10, TBL_OPEN);
    write_entry(21, 0, PHASE_PREOPEN, 1'b1, 1'b1, 11, 10, 0, 10, TBL_SAME_LEGS);
    read_links(10, 3'b010, 20, 0);
    write_reg(INSTR_INDEX, 21);
    write_reg(INSTR_CMD, 1);
    apb_access(1'b0, INSTR_INFO, '0, rdata, error);
    if (rdata[12] !== 1'b0) begin
      $error("refused spread 21 reads as configured");
      errors++;
    end
    write_entry(12, 0, PHASE_CLOSED, 1'b1, 1'b0, 0, 0, 2000, 2, TBL_OK);

    // Refused at once while running, and a read leaves INSTR_STATUS
    write_reg(CTRL, 1);
    apb_access(1'b1, INSTR_CMD, 32'd2, rdata, error);
    if (last_wait != 0 || error !== 1'b1) begin
      $error("write while running took %0d wait states with PSLVERR %b", last_wait, error);
      errors++;
    end
    expect_reg(INSTR_STATUS, TBL_RUNNING, "write while running");
    write_reg(CTRL, 0);
    repeat (2) @(negedge clk);
    read_links(12, 3'b000, 0, 0);
    expect_reg(INSTR_STATUS, TBL_RUNNING, "status after a read");

    // Removal of spread 20 frees both legs
    write_entry(20, 0, PHASE_PREOPEN, 1'b0, 1'b1, 10, 11, -50, 10, TBL_OK);
    expect_relation(1'b0, 20, 10, 11, -50, 1000, 900, 150);
    read_links(10, 3'b000, 0, 0);
    read_links(11, 3'b000, 0, 0);
    read_links(20, 3'b001, 0, 0);

    repeat (4) @(negedge clk);
    if (relations.size() != 0) begin
      $error("%0d relation writes left over", relations.size());
      errors++;
    end
    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED");
    $finish;
  end

endmodule
