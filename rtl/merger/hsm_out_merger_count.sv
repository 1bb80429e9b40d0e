// ============================================================================
// hsm_out_merger_count.sv : 64-bit channel sequence counter
// ============================================================================

module hsm_out_merger_count
  import hsm_pkg::*;
(
    input  logic             clk,
    input  logic             rst_n,
    input  logic             step,
    output logic [SEQ_W-1:0] value
);

  localparam int HALF_W = SEQ_W / 2;

  logic [HALF_W-1:0] low;
  logic [HALF_W-1:0] high;
  logic [HALF_W-1:0] high_plus_one;
  logic              high_stale;
  logic              carry;

  assign value = {high, low};
  assign carry = &low;

  // The upper half takes a precomputed increment, so each stage holds one
  // 32-bit add. The increment is refreshed the cycle after the upper half
  // moves, long before the next carry 2^32 steps later.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      low           <= '0;
      high          <= '0;
      high_plus_one <= HALF_W'(1);
      high_stale    <= 1'b0;
    end else begin
      if (step) begin
        low <= low + 1'b1;
      end
      if (step && carry) begin
        high <= high_plus_one;
      end
      if (high_stale) begin
        high_plus_one <= high + 1'b1;
      end
      if (high_stale != (step && carry)) begin
        high_stale <= step && carry;
      end
    end
  end

endmodule
