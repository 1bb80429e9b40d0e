// ============================================================================
// seq_mask_check.sv : proof checker for the empty-port block of a release
// ============================================================================

module seq_mask_check
  import hsm_pkg::*;
(
    input logic                 clk,
    input logic                 rst_n,
    input logic [NUM_PORTS-1:0] head_q,
    input logic [NUM_PORTS-1:0] active,
    input logic [NUM_PORTS-1:0] head_next,
    input logic [NUM_PORTS-1:0] horizon_mask,
    input logic                 missing_q
);

  // The block as it would be with the sampled set of the tree always taken,
  // never the held mask_q
  logic missing_free = 1'b0;
  logic running = 1'b0;

  always_ff @(posedge clk) begin
    missing_free <= |(active & ~head_next & ~horizon_mask);
    running      <= rst_n;
  end

  // Both copies start in reset
  logic started = 1'b0;

  always_ff @(posedge clk) begin
    started <= 1'b1;
  end

  always_comb begin
    if (!started) begin
      assume (!rst_n);
    end
    if (started && running && rst_n && (head_q != '0)) begin
      assert (missing_q == missing_free);
    end
  end

endmodule
