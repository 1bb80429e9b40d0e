// ============================================================================
// fakeram7_256x32.sv : simulation model of the 256 x 32 RAM macro
// ============================================================================

// Contents start random, because nothing may rely on a RAM after reset.
module fakeram7_256x32 (
    input  logic        clk,
    input  logic        ce_in,
    input  logic        we_in,
    input  logic [ 7:0] addr_in,
    input  logic [31:0] wd_in,
    output logic [31:0] rd_out
);

  logic [31:0] mem[256];

  initial begin
    for (int i = 0; i < 256; i++) begin
      mem[i] = 32'({$urandom, $urandom});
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
