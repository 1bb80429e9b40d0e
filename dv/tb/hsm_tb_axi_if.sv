// ============================================================================
// hsm_tb_axi_if.sv : testbench AXI4 write port
// ============================================================================

interface hsm_tb_axi_if (
    input logic clk
);

  logic [  3:0] awid;
  logic [ 47:0] awaddr;
  logic [  7:0] awlen;
  logic [  2:0] awsize;
  logic [  1:0] awburst;
  logic         awlock;
  logic [  3:0] awcache;
  logic [  2:0] awprot;
  logic [  3:0] awqos;
  logic         awvalid;
  logic         awready;
  logic [255:0] wdata;
  logic [ 31:0] wstrb;
  logic         wlast;
  logic         wvalid;
  logic         wready;
  logic [  3:0] bid;
  logic [  1:0] bresp;
  logic         bvalid;
  logic         bready;

  clocking subordinate_cb @(posedge clk);
    default input #1step output #0;
    input awid, awaddr, awlen, awsize, awburst, awlock, awcache, awprot, awqos, awvalid;
    output awready;
    input wdata, wstrb, wlast, wvalid;
    output wready;
    output bid, bresp, bvalid;
    input bready;
  endclocking

endinterface
