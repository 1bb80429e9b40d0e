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

  hsm_mirror_if mirror ();

  hsm_ingress #(
      .PORT(PORT)
  ) u_dut (
      .clk          (tb.clk),
      .rst_n        (tb.rst_n),
      .tod          (tb.tod),
      .axis         (axis),
      .port         (port),
      .mirror       (mirror),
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
    env.mirror_vif = mirror;
    env.run();
    $finish;
  end

  // Watchdog
  initial begin
    #(MAX_TIME);
    $fatal(1, "watchdog: simulation time limit reached");
  end

endmodule
