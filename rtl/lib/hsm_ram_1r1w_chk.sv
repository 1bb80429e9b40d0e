// ============================================================================
// hsm_ram_1r1w_chk.sv : access count and port collision of a 1R1W RAM
// ============================================================================

module hsm_ram_1r1w_chk #(
    parameter int ADDR_W = 8
) (
    input logic              clk,
    input logic              re,
    input logic [ADDR_W-1:0] raddr,
    input logic              we,
    input logic [ADDR_W-1:0] waddr
);

  string path;

  // The wrapper tells whether it maps to macros or flops, so that a test can
  // count SRAM accesses alone
  initial begin
    path = $sformatf("%m");
    hsm_ram_stats_pkg::enroll(path, !hsm_ram_1r1w.USE_MACRO);
  end

  always @(posedge clk) begin
    if (re === 1'b1) begin
      hsm_ram_stats_pkg::note(path, 1'b0);
    end
    if (we === 1'b1) begin
      hsm_ram_stats_pkg::note(path, 1'b1);
    end
  end

  a_no_collision :
  assert property (@(posedge clk) !((re === 1'b1) && (we === 1'b1) && (raddr == waddr)))
  else $error("RAM read and write of one address in one cycle");

endmodule
