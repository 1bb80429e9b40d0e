// ============================================================================
// hsm_mirror_stream_if.sv : mirror link beat channel with TUSER
// ============================================================================

interface hsm_mirror_stream_if;

  import hsm_pkg::*;

  logic [    BEAT_W-1:0] tdata;
  logic [MIR_USER_W-1:0] tuser;
  logic                  tvalid;
  logic                  tready;
  logic                  tlast;

  modport source(output tdata, output tuser, output tvalid, output tlast, input tready);

  modport sink(input tdata, input tuser, input tvalid, input tlast, output tready);

endinterface
