// ============================================================================
// hsm_ram_sp_chk.sv : access count of a single-port RAM
// ============================================================================

module hsm_ram_sp_chk #(
    parameter int SLICES = 1
) (
    input logic              clk,
    input logic              ce,
    input logic [SLICES-1:0] we
);

  string path;

  // The wrapper tells whether it maps to macros or flops, so that a test can
  // count SRAM accesses alone
  initial begin
    path = $sformatf("%m");
    hsm_ram_stats_pkg::enroll(path, !hsm_ram_sp.USE_MACRO);
  end

  always @(posedge clk) begin
    if (ce === 1'b1) begin
      hsm_ram_stats_pkg::note(path, we != '0);
    end
  end

  a_no_x_enable :
  assert property (@(posedge clk) (ce === 1'b1) |-> !$isunknown(we))
  else $error("RAM write enable unknown during an access");

endmodule
