// ============================================================================
// hsm_tb_pair_link_if.sv : mirror link between two engines
// ============================================================================

interface hsm_tb_pair_link_if (
    input logic clk
);

  // Sending engine, mirror out
  logic [255:0] out_tdata;
  logic [ 82:0] out_tuser;
  logic         out_tvalid;
  logic         out_tready;
  logic         out_tlast;
  logic [127:0] out_published;

  // Receiving engine, mirror in
  logic [255:0] in_tdata;
  logic [ 82:0] in_tuser;
  logic         in_tvalid;
  logic         in_tready;
  logic         in_tlast;
  logic [127:0] in_published;

  clocking link_cb @(posedge clk);
    default input #1step output #0;
    input out_tdata, out_tuser, out_tvalid, out_tlast, out_published, in_tready;
    output out_tready, in_tdata, in_tuser, in_tvalid, in_tlast, in_published;
  endclocking

endinterface
