// ============================================================================
// hsm_table_if.sv : indirect table access window from registers
// ============================================================================

interface hsm_table_if #(
    parameter int ADDR_W = 12,
    parameter int DATA_W = 128
);

  // req holds until ack; rdata is valid with ack of a read
  logic              req;
  logic              write;
  logic [ADDR_W-1:0] addr;
  logic [DATA_W-1:0] wdata;
  logic              ack;
  logic [DATA_W-1:0] rdata;

  modport csr(output req, output write, output addr, output wdata, input ack, input rdata);

  modport unit(input req, input write, input addr, input wdata, output ack, output rdata);

endinterface
