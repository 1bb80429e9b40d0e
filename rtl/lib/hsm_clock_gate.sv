// ============================================================================
// hsm_clock_gate.sv : latch-based integrated clock gate model
// ============================================================================

// Stands for the library's integrated clock gate. The latch is open while
// the clock is low, so the enable must settle within the cycle before the
// edge it passes and a glitch on it never reaches the gated clock.
module hsm_clock_gate (
    input  logic clk,
    input  logic enable,
    output logic gated_clk
);

  logic enable_latch;

  always_latch begin
    if (!clk) begin
      enable_latch = enable;
    end
  end

  assign gated_clk = clk && enable_latch;

endmodule
