// ============================================================================
// hsm_clock_gate.sv : integrated clock gate wrapper
// ============================================================================

// Synthesis for layout defines HSM_ASAP7_CELLS and gets the library's
// integrated clock gate, whose enable setup and hold the layout times. The
// latch model below stands for it elsewhere. The latch is open while the
// clock is low, so the enable must settle within the cycle before the edge
// it passes and a glitch on it never reaches the gated clock.
module hsm_clock_gate (
    input  logic clk,
    input  logic enable,
    output logic gated_clk
);

`ifdef HSM_ASAP7_CELLS

  ICGx1_ASAP7_75t_R u_cell (
      .CLK (clk),
      .ENA (enable),
      .SE  (1'b0),
      .GCLK(gated_clk)
  );

`else

  logic enable_latch;

  always_latch begin
    if (!clk) begin
      enable_latch = enable;
    end
  end

  assign gated_clk = clk && enable_latch;

`endif

endmodule
