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

  // Relation copy, written only while the engine is stopped
  logic                          cfg_relation;
  relation_cfg_t                 cfg_rel;

  modport router(
      output valid,
      input ready,
      output cmd,
      output cfg_write,
      output cfg_local,
      output cfg_instrument,
      output cfg_base,
      output cfg_relation,
      output cfg_rel
  );

  modport lane(
      input valid,
      output ready,
      input cmd,
      input cfg_write,
      input cfg_local,
      input cfg_instrument,
      input cfg_base,
      input cfg_relation,
      input cfg_rel
  );

endinterface
