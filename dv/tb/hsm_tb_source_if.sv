// ============================================================================
// hsm_tb_source_if.sv : testbench AXI4-Stream source (ingress port)
// ============================================================================

interface hsm_tb_source_if (
    input logic clk
);

  logic [255:0] tdata;
  logic         tvalid;
  logic         tready;
  logic         tlast;

  clocking source_cb @(posedge clk);
    default input #1step output #0;
    output tdata, tvalid, tlast;
    input tready;
  endclocking

endinterface
