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

  // Mirror settings. mir_detach and mir_failover pulse in the cycle such a
  // write is taken, with mir_mode already showing the new mode.
  logic [                 1:0] mir_mode;
  logic                        mir_quiet;
  logic [MIR_INTERVAL_LOG2_W-1:0] mir_interval;
  logic [          MIR_IDLE_W-1:0] mir_idle;
  logic                        mir_detach;
  logic                        mir_failover;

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

  // Mirror status
  logic                        mir_started;
  logic                        mir_in_flight;
  logic                        mir_idle_state;
  logic                        mir_link_error;
  logic [                 2:0] mir_link_cause;
  logic                        digest_idle;
  logic                        mir_held;
  logic [                 1:0] mir_mismatch;
  logic [MIR_INTERVAL_NUM_W-1:0] mir_fail_interval;
  logic [           SEQ_W-1:0] mir_fail_first;
  logic [           SEQ_W-1:0] mir_fail_last;
  logic                        mir_compared_any;
  logic [MIR_INTERVAL_NUM_W-1:0] mir_last_compared;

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
      output mir_mode,
      output mir_quiet,
      output mir_interval,
      output mir_idle,
      output mir_detach,
      output mir_failover,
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
      input instr_status,
      input mir_started,
      input mir_in_flight,
      input mir_idle_state,
      input mir_link_error,
      input mir_link_cause,
      input digest_idle,
      input mir_held,
      input mir_mismatch,
      input mir_fail_interval,
      input mir_fail_first,
      input mir_fail_last,
      input mir_compared_any,
      input mir_last_compared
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

  modport mirror(
      input run,
      input seq_base,
      input seq_base_load,
      input mir_mode,
      input mir_interval,
      input mir_idle,
      input mir_detach,
      input mir_failover,
      output mir_started,
      output mir_in_flight,
      output mir_idle_state,
      output mir_link_error,
      output mir_link_cause
  );

  modport digest(
      input mir_mode,
      input mir_quiet,
      input mir_detach,
      input mir_failover,
      output digest_idle,
      output mir_held,
      output mir_mismatch,
      output mir_fail_interval,
      output mir_fail_first,
      output mir_fail_last,
      output mir_compared_any,
      output mir_last_compared
  );

endinterface
