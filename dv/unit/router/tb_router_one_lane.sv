// ============================================================================
// tb_router_one_lane.sv : router unit test at the one-lane build size
// ============================================================================

module tb_router_one_lane;

  tb_router #(
      .NUM_LANES       (1),
      .LANE_INSTRUMENTS(64)
  ) u_tb ();

endmodule
