// ============================================================================
// hsm_tb_system_if.sv : testbench reset and time of day
// ============================================================================

interface hsm_tb_system_if (
    input logic clk
);

  logic        rst_n;
  logic [63:0] tod;
  longint      cycle;
  longint      tod_offset;

  // Time core: ns counter at 600 MHz, 5/3 ns a cycle, able to jump forward
  always_ff @(posedge clk) begin
    cycle <= cycle + 1;
    tod   <= 64'(tod_offset + ((cycle + 1) * 5) / 3);
  end

  clocking drive_cb @(posedge clk);
    default input #1step output #0;
    output rst_n;
  endclocking

  clocking monitor_cb @(posedge clk);
    default input #1step output #0;
    input rst_n, tod, cycle;
  endclocking

endinterface
