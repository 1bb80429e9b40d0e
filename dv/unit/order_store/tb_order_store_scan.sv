// ============================================================================
// tb_order_store_scan.sv : two-row flag scan after one set
// ============================================================================

module tb_order_store_scan;

  import hsm_pkg::*;
  import hsm_lane_pkg::*;

  // Smallest store with two scan rows, one flag set in the second row
  localparam int SLOTS = 256;
  localparam int ROWS = SLOTS / SCAN_ROW_W;
  localparam int SET_SLOT = SCAN_ROW_W;

  logic clk = 1'b0;
  logic rst_n = 1'b0;

  always #1 clk = !clk;

  hsm_store_if port ();
  logic [$clog2(SLOTS+1)-1:0] occupancy;

  hsm_order_store #(
      .LANE_SLOTS(SLOTS)
  ) u_dut (
      .clk      (clk),
      .rst_n    (rst_n),
      .port     (port),
      .occupancy(occupancy)
  );

  bit valid_flag[SLOTS];
  bit trace;
  int cycle = 0;
  int scan_edges = 0;
  int errors = 0;

  // ==========================================================================
  // Edge monitor
  // ==========================================================================

  always @(posedge clk) begin
    if (rst_n && port.scan_read) scan_edges++;
    if (trace) begin
      $display("cycle %0d set %b/%0d clear %b/%0d scan %b/%0d bits %h rows %h %h", cycle,
               port.valid_set, port.valid_set_slot, port.valid_clear, port.valid_clear_slot,
               port.scan_read, port.scan_row, port.scan_bits, u_dut.flag_rows[1],
               u_dut.flag_rows[0]);
    end
    cycle++;
  end

  // ==========================================================================
  // Stimulus
  // ==========================================================================

  initial begin
    trace = $test$plusargs("trace");
    port.read = 0;
    port.write = 0;
    port.valid_set = 0;
    port.valid_set_slot = '0;
    port.valid_clear = 0;
    port.valid_clear_slot = '0;
    port.alloc_take = 0;
    port.free_push = 0;
    port.transient_take = 0;
    port.scan_read = 0;
    port.scan_row = '0;
    port.flag_read = 0;
    port.quad_read = 0;
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    @(negedge clk);

    // One flag set
    port.valid_set <= 1'b1;
    port.valid_set_slot <= SLOT_W'(SET_SLOT);
    valid_flag[SET_SLOT] = 1;
    @(negedge clk);
    port.valid_set <= 1'b0;
    @(negedge clk);
    @(negedge clk);

    // The scan request is dropped at the end of each pass and raised again at
    // the start of the next, in the same time step, exactly as in
    // tb_order_store. The later assignment must win, so the store sees the
    // request at every row.
    for (int r = 0; r < ROWS; r++) begin
      port.scan_read <= 1'b1;
      port.scan_row  <= (SLOT_W - SCAN_BITS_W)'(r);
      @(negedge clk);
      port.scan_read <= 1'b0;
      for (int i = 0; i < SCAN_ROW_W; i++) begin
        if (port.scan_bits[i] !== valid_flag[r*SCAN_ROW_W+i]) begin
          $error("scan bit of slot %0d is %0d", r * SCAN_ROW_W + i, port.scan_bits[i]);
          errors++;
        end
      end
    end
    @(negedge clk);

    if (scan_edges != ROWS) begin
      $error("scan requested at %0d clock edges, expected %0d", scan_edges, ROWS);
      errors++;
    end
    $display("%0d scan rows requested, %0d seen at a clock edge", ROWS, scan_edges);
    if (errors == 0) $display("TEST PASSED");
    else $error("TEST FAILED with %0d errors", errors);
    $finish;
  end

  // Watchdog
  initial begin
    #1000;
    $fatal(1, "TEST FAILED: watchdog");
  end

endmodule
