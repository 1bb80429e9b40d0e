// ============================================================================
// hsm_tb_apb_if.sv : testbench APB4 port
// ============================================================================

interface hsm_tb_apb_if (
    input logic clk
);

  logic [11:0] paddr;
  logic [ 2:0] pprot;
  logic        psel;
  logic        penable;
  logic        pwrite;
  logic [31:0] pwdata;
  logic [ 3:0] pstrb;
  logic        pready;
  logic [31:0] prdata;
  logic        pslverr;

  clocking requester_cb @(posedge clk);
    default input #1step output #0;
    output paddr, pprot, psel, penable, pwrite, pwdata, pstrb;
    input pready, prdata, pslverr;
  endclocking

endinterface
