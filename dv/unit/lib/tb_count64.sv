// ============================================================================
// tb_count64.sv : 64-bit counter across the 32-bit carry
// ============================================================================

module tb_count64;

  import hsm_pkg::*;

  localparam int STEPS = 20000;

  logic             clk = 1'b0;
  logic             rst_n = 1'b0;
  logic             step = 1'b0;
  logic [SEQ_W-1:0] value;
  logic [SEQ_W-1:0] expected;
  int               errors = 0;
  int               cycle = 0;
  logic [     31:0] forced_low;

  always #1 clk = !clk;

  hsm_count64 u_count (
      .clk  (clk),
      .rst_n(rst_n),
      .step (step),
      .value(value)
  );

  always @(posedge clk) begin
    cycle++;
    if (cycle > 10 * STEPS) $fatal(1, "watchdog: %0d cycles", cycle);
  end

  // The lower half is forced close to its carry, with no step in that
  // cycle, so the reference only has to take the same value.
  task automatic jump_low(logic [31:0] low);
    @(negedge clk);
    step       = 1'b0;
    forced_low = low;
    force u_count.low = forced_low;
    @(negedge clk);
    release u_count.low;
    expected[31:0] = low;
  endtask

  task automatic run_steps(int count);
    for (int i = 0; i < count; i++) begin
      @(negedge clk);
      if (value !== expected) begin
        errors++;
        if (errors < 10) $display("MISMATCH value 0x%0h expected 0x%0h", value, expected);
      end
      step = $urandom_range(3) != 0;
      if (step) expected++;
    end
    @(negedge clk);
    step = 1'b0;
  endtask

  initial begin
    expected = '0;
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    run_steps(100);
    for (int carry = 0; carry < 5; carry++) begin
      jump_low(32'hFFFF_FFF0 + 32'($urandom_range(12)));
      run_steps(40);
    end
    jump_low(32'hFFFF_FFFF);
    run_steps(STEPS);
    @(negedge clk);
    if (value !== expected) errors++;
    if (value[63:32] !== 32'd6) begin
      errors++;
      $display("MISMATCH upper half %0d after six carries", value[63:32]);
    end
    if (errors == 0) begin
      $display("TEST PASSED");
    end else begin
      $display("TEST FAILED with %0d mismatches", errors);
      $error("counter test failed");
    end
    $finish;
  end

endmodule
