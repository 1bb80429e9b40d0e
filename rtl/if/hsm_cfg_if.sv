// ============================================================================
// hsm_cfg_if.sv : register settings to units and their status back
// ============================================================================

interface hsm_cfg_if;

  import hsm_pkg::*;

  // Settings
  logic                        run;
  logic [       NUM_PORTS-1:0] port_enable;
  logic [       MAX_LANES-1:0] lane_enable;
  logic [          HOLD_W-1:0] hold_window;
  logic [           SEQ_W-1:0] seq_base;
  logic                        seq_base_load;
  logic [           QTY_W-1:0] max_quantity;
  logic [      AXI_ADDR_W-1:0] jrn_base;
  logic [JRN_PAGES_LOG2_W-1:0] jrn_pages_log2;
  logic [                15:0] jrn_idle_flush;
  logic [           SEQ_W-1:0] jrn_consumer;
  logic                        jrn_consumer_load;
  logic                        jrn_retry;
  logic [       NUM_PORTS-1:0] kill_req;
  logic [       SESSION_W-1:0] kill_session;
  logic                        journal_enable;
  logic                        report_enable;
  logic                        md_enable;

  // Status, each field driven by one unit
  logic [       NUM_PORTS-1:0] kill_ack;
  logic [       NUM_PORTS-1:0] port_idle;
  logic [           SEQ_W-1:0] next_seq;
  logic                        seq_idle;
  logic [           SEQ_W-1:0] jrn_committed;
  logic                        jrn_error;
  logic [                 3:0] jrn_failed;
  logic                        jrn_idle;
  logic                        router_idle;
  logic                        merger_idle;

  // Outcome of an instrument table write (table_status_e), valid with the
  // acknowledge of the write
  logic [                 3:0] instr_status;

  modport csr(
      output run,
      output port_enable,
      output lane_enable,
      output hold_window,
      output seq_base,
      output seq_base_load,
      output max_quantity,
      output jrn_base,
      output jrn_pages_log2,
      output jrn_idle_flush,
      output jrn_consumer,
      output jrn_consumer_load,
      output jrn_retry,
      output kill_req,
      output kill_session,
      output journal_enable,
      output report_enable,
      output md_enable,
      input kill_ack,
      input port_idle,
      input next_seq,
      input seq_idle,
      input jrn_committed,
      input jrn_error,
      input jrn_failed,
      input jrn_idle,
      input router_idle,
      input merger_idle,
      input instr_status
  );

  // Ingress units drive their bits of kill_ack and port_idle through the
  // top level, not through this modport
  modport ingress(
      input run,
      input port_enable,
      input max_quantity,
      input kill_req,
      input kill_session
  );

  modport sequencer(
      input run,
      input port_enable,
      input hold_window,
      input seq_base,
      input seq_base_load,
      output next_seq,
      output seq_idle
  );

  modport journal(
      input run,
      input jrn_base,
      input jrn_pages_log2,
      input jrn_idle_flush,
      input jrn_consumer,
      input jrn_consumer_load,
      input jrn_retry,
      input journal_enable,
      output jrn_committed,
      output jrn_error,
      output jrn_failed,
      output jrn_idle
  );

  modport router(input run, input lane_enable, output router_idle, output instr_status);

  modport merger(input run, input seq_base_load, output merger_idle);

endinterface
