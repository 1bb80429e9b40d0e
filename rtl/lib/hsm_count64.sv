// ============================================================================
// hsm_count64.sv : 64-bit event counter in two 32-bit halves
// ============================================================================

module hsm_count64 (
    input  logic        clk,
    input  logic        rst_n,
    input  logic        step,
    output logic [63:0] value
);

  logic [31:0] low;
  logic [31:0] high;
  logic [31:0] high_plus_one;
  logic        high_stale;
  logic        wrap;
  logic        count_clk;

  assign value = {high, low};
  assign wrap  = step && (low == '1);

  // The counter is clocked only on steps, through a gate of its own.
  // Synthesis turns the conditional increment into toggle flops with one
  // enable a bit and leaves most counters without a clock gate, so the gate
  // is placed here. It is open in reset for the synchronous reset.
  hsm_clock_gate u_clock_gate (
      .clk      (clk),
      .enable   (step || !rst_n),
      .gated_clk(count_clk)
  );

  // The high half loads a prepared increment, so each stage holds one
  // 32-bit adder. The increment is refreshed at the step after the high
  // half moves, long before the next wrap 2^32 steps later.
  always_ff @(posedge count_clk) begin
    if (!rst_n) begin
      low           <= '0;
      high          <= '0;
      high_plus_one <= 32'd1;
      high_stale    <= 1'b0;
    end else begin
      if (step) begin
        low <= low + 1'b1;
      end
      if (wrap) begin
        high <= high_plus_one;
      end
      if (high_stale) begin
        high_plus_one <= high + 1'b1;
      end
      if (high_stale != wrap) begin
        high_stale <= wrap;
      end
    end
  end

endmodule
