// ============================================================================
// hsm_tb_cell_probes.sv : clock edges of flop cells, macro enables
// ============================================================================

module hsm_tb_flop_probe #(
    parameter bit FALLING = 1'b0
) (
    input logic clk
);

  int index;

  initial index = hsm_tb_pkg::hsm_tb_activity_log::enroll_flop($sformatf("%m"));

  if (FALLING) begin : g_falling
    always @(negedge clk) hsm_tb_pkg::hsm_tb_activity_log::flop_edge(index);
  end else begin : g_rising
    always @(posedge clk) hsm_tb_pkg::hsm_tb_activity_log::flop_edge(index);
  end

endmodule

module hsm_tb_macro_probe (
    input logic clk,
    input logic access
);

  initial hsm_tb_pkg::hsm_tb_activity_log::enroll_macro();

  always @(posedge clk) begin
    if (access !== 1'b0) begin
      hsm_tb_pkg::hsm_tb_activity_log::macro_access();
    end
  end

endmodule

// ----------------------------------------------------------------------------
// Flop cells
// ----------------------------------------------------------------------------
bind DFFHQNx1_ASAP7_75t_R hsm_tb_flop_probe u_activity (.clk(CLK));
bind DFFHQNx2_ASAP7_75t_R hsm_tb_flop_probe u_activity (.clk(CLK));
bind DFFHQNx3_ASAP7_75t_R hsm_tb_flop_probe u_activity (.clk(CLK));
bind DFFHQx4_ASAP7_75t_R hsm_tb_flop_probe u_activity (.clk(CLK));
bind DFFASRHQNx1_ASAP7_75t_R hsm_tb_flop_probe u_activity (.clk(CLK));
bind DFFLQNx1_ASAP7_75t_R hsm_tb_flop_probe #(.FALLING(1'b1)) u_activity (.clk(CLK));
bind DFFLQNx2_ASAP7_75t_R hsm_tb_flop_probe #(.FALLING(1'b1)) u_activity (.clk(CLK));
bind DFFLQNx3_ASAP7_75t_R hsm_tb_flop_probe #(.FALLING(1'b1)) u_activity (.clk(CLK));
bind DFFLQx4_ASAP7_75t_R hsm_tb_flop_probe #(.FALLING(1'b1)) u_activity (.clk(CLK));

// ----------------------------------------------------------------------------
// RAM macros
// ----------------------------------------------------------------------------
bind fakeram7_2048x39 hsm_tb_macro_probe u_activity (
    .clk   (clk),
    .access(ce_in)
);
bind fakeram7_256x32 hsm_tb_macro_probe u_activity (
    .clk   (clk),
    .access(ce_in)
);
bind fakeregfile_128x64 hsm_tb_macro_probe u_activity (
    .clk   (rclk),
    .access(ren_in || wen_in)
);
