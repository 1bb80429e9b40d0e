// ============================================================================
// hsm_tb_lane_probe.sv : command take log of each lane
// ============================================================================

module hsm_tb_lane_probe
  import hsm_pkg::*;
#(
    parameter int LANE = 0
) (
    input logic      clk,
    input logic      rst_n,
    input logic      cmd_valid,
    input logic      cmd_ready,
    input logic      take_valid,
    input logic      take_ready,
    input lane_cmd_t take_cmd
);

  initial hsm_tb_pkg::hsm_tb_lane_log::enroll(LANE);

  // The cycle comes from the testbench clock, because the lane clock may be
  // gated while the lane is idle
  always @(posedge clk) begin
    if (rst_n === 1'b1) begin
      hsm_tb_pkg::hsm_tb_lane_log::sample (
          LANE, hsm_tb_top.sys.cycle, cmd_valid === 1'b1 && cmd_ready === 1'b1, take_valid === 1'b1,
          take_ready === 1'b1, take_cmd.client_id, int'(take_cmd.op));
    end
  end

endmodule

bind hsm_lane hsm_tb_lane_probe #(
    .LANE(LANE)
) u_figures_probe (
    .clk       (clk),
    .rst_n     (rst_n),
    .cmd_valid (cmd.valid),
    .cmd_ready (cmd.ready),
    .take_valid(in_valid),
    .take_ready(in_ready),
    .take_cmd  (in_cmd)
);
