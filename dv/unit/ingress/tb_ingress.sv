// ============================================================================
// tb_ingress.sv : self-checking unit testbench of the ingress port
// ============================================================================

module tb_ingress;

  import hsm_pkg::*;
  import ingress_tb_pkg::*;

  localparam int PORT = 5;
  localparam longint MAX_TIME = 64'd20_000_000;

  ingress_tb_if tb ();
  hsm_axis_if axis ();
  hsm_port_if port ();
  hsm_cfg_if cfg ();
  hsm_table_if #(
      .ADDR_W(TABLE_ADDR_W),
      .DATA_W(TABLE_DATA_W)
  ) session_table ();

  ingress_settings settings;
  ingress_env env;

  // Clock
  initial tb.clk = 1'b0;
  always #5 tb.clk = !tb.clk;

  // Mirror off
  hsm_mirror_if mirror_off ();
  assign mirror_off.standby      = 1'b0;
  assign mirror_off.replay_valid = 1'b0;
  assign mirror_off.replay_port  = '0;
  assign mirror_off.replay       = '0;
  assign mirror_off.failover     = 1'b0;

  hsm_ingress #(
      .PORT(PORT)
  ) u_dut (
      .clk          (tb.clk),
      .rst_n        (tb.rst_n),
      .tod          (tb.tod),
      .axis         (axis),
      .port         (port),
      .mirror       (mirror_off),
      .cfg          (cfg),
      .session_table(session_table),
      .kill_ack     (tb.kill_ack),
      .idle         (tb.idle)
  );

  // Test
  initial begin
    settings = new();
    settings.read_plusargs();
    env = new(PORT, settings);
    env.tb = tb;
    env.axis = axis;
    env.port_vif = port;
    env.cfg = cfg;
    env.table_vif = session_table;
    env.run();
    $finish;
  end

  // Watchdog
  initial begin
    #(MAX_TIME);
    $fatal(1, "watchdog: simulation time limit reached");
  end

endmodule
