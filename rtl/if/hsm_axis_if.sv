// ============================================================================
// hsm_axis_if.sv : AXI4-Stream beat channel
// ============================================================================

interface hsm_axis_if #(
    parameter int DATA_W = hsm_pkg::BEAT_W
);

  logic [DATA_W-1:0] tdata;
  logic              tvalid;
  logic              tready;
  logic              tlast;

  modport source(output tdata, output tvalid, output tlast, input tready);

  modport sink(input tdata, input tvalid, input tlast, output tready);

endinterface
