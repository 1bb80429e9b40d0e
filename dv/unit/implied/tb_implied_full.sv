// ============================================================================
// tb_implied_full.sv : implied unit testbench at 256 lane instruments
// ============================================================================

module tb_implied_full;

  tb_implied #(.INSTRUMENTS(hsm_pkg::FULL_LANE_INSTR)) u_tb ();

endmodule
