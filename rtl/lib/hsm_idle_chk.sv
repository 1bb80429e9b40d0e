// ============================================================================
// hsm_idle_chk.sv : bus data holds while its unit is idle
// ============================================================================

module hsm_idle_chk #(
    parameter int WIDTH = 32
) (
    input logic             clk,
    input logic             rst_n,
    input logic             idle,
    input logic [WIDTH-1:0] data
);

  // A bus may still change in the first idle cycle, as the result of the
  // last busy one, so only the second and later idle cycles are compared
  logic idle_q;
  logic checked;
  int   index;

  assign checked = rst_n && idle && idle_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      idle_q <= 1'b0;
    end else if (idle_q != idle) begin
      idle_q <= idle;
    end
  end

  // Cycle count
  initial index = hsm_hold_stats_pkg::enroll($sformatf("%m"));

  always @(posedge clk) begin
    if (checked === 1'b1) begin
      hsm_hold_stats_pkg::note(index);
    end
  end

  // X to X counts as held, so case equality
  a_idle_hold :
  assert property (@(posedge clk) disable iff (!rst_n) checked |-> data === $past(data))
  else $error("%m: bus data changes while its unit is idle");

endmodule
