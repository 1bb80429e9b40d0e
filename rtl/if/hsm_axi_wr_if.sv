// ============================================================================
// hsm_axi_wr_if.sv : AXI4 write channels of the journal
// ============================================================================

interface hsm_axi_wr_if;

  import hsm_pkg::*;

  // Write address
  logic [  AXI_ID_W-1:0] awid;
  logic [AXI_ADDR_W-1:0] awaddr;
  logic [           7:0] awlen;
  logic [           2:0] awsize;
  logic [           1:0] awburst;
  logic                  awvalid;
  logic                  awready;

  // Write data
  logic [AXI_DATA_W-1:0] wdata;
  logic [AXI_STRB_W-1:0] wstrb;
  logic                  wlast;
  logic                  wvalid;
  logic                  wready;

  // Write response
  logic [  AXI_ID_W-1:0] bid;
  logic [           1:0] bresp;
  logic                  bvalid;
  logic                  bready;

  modport manager(
      output awid,
      output awaddr,
      output awlen,
      output awsize,
      output awburst,
      output awvalid,
      input awready,
      output wdata,
      output wstrb,
      output wlast,
      output wvalid,
      input wready,
      input bid,
      input bresp,
      input bvalid,
      output bready
  );

  modport subordinate(
      input awid,
      input awaddr,
      input awlen,
      input awsize,
      input awburst,
      input awvalid,
      output awready,
      input wdata,
      input wstrb,
      input wlast,
      input wvalid,
      output wready,
      output bid,
      output bresp,
      output bvalid,
      input bready
  );

endinterface
