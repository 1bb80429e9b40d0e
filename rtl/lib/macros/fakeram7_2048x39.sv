// ============================================================================
// fakeram7_2048x39.sv : simulation model of the 2048 x 39 RAM macro
// ============================================================================

// Contents start random, because nothing may rely on a RAM after reset.
module fakeram7_2048x39 (
    input  logic        clk,
    input  logic        ce_in,
    input  logic        we_in,
    input  logic [10:0] addr_in,
    input  logic [38:0] wd_in,
    output logic [38:0] rd_out
);

  logic [38:0] mem[2048];

  initial begin
    for (int i = 0; i < 2048; i++) begin
      mem[i] = 39'({$urandom, $urandom});
    end
  end

  always @(posedge clk) begin
    if (ce_in && we_in) begin
      mem[addr_in] <= wd_in;
    end
    if (ce_in && !we_in) begin
      rd_out <= mem[addr_in];
    end
  end

endmodule
