// ============================================================================
// hsm_tb_sink_if.sv : testbench AXI4-Stream sink (report, market data)
// ============================================================================

interface hsm_tb_sink_if (
    input logic clk
);

  logic [255:0] tdata;
  logic         tvalid;
  logic         tready;
  logic         tlast;

  clocking sink_cb @(posedge clk);
    default input #1step output #0;
    input tdata, tvalid, tlast;
    output tready;
  endclocking

endinterface
