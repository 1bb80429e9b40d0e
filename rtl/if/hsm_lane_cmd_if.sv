// ============================================================================
// hsm_lane_cmd_if.sv : router commands and table writes to one lane
// ============================================================================

interface hsm_lane_cmd_if;

  import hsm_pkg::*;

  logic                          valid;
  logic                          ready;
  lane_cmd_t                     cmd;

  // Instrument table copy, written only while the engine is stopped
  logic                          cfg_write;
  logic      [LOCAL_INSTR_W-1:0] cfg_local;
  logic      [      INSTR_W-1:0] cfg_instrument;
  logic      [      PRICE_W-1:0] cfg_base;

  modport router(
      output valid,
      input ready,
      output cmd,
      output cfg_write,
      output cfg_local,
      output cfg_instrument,
      output cfg_base
  );

  modport lane(
      input valid,
      output ready,
      input cmd,
      input cfg_write,
      input cfg_local,
      input cfg_instrument,
      input cfg_base
  );

endinterface
