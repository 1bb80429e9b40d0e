// ============================================================================
// hsm_stat_if.sv : counter events to the register block
// ============================================================================

interface hsm_stat_if;

  import hsm_pkg::*;

  // Sequencer
  logic                released;
  logic                late;
  logic [  PORT_W-1:0] late_port;
  logic                stall_journal;
  logic                stall_router;

  // Merger, one strobe per report or update sent
  logic                report;
  logic                reject;
  logic [REASON_W-1:0] reject_reason;
  logic                fill;
  logic                md_update;

  modport sequencer(
      output released,
      output late,
      output late_port,
      output stall_journal,
      output stall_router
  );

  modport merger(output report, output reject, output reject_reason, output fill, output md_update);

  modport csr(
      input released,
      input late,
      input late_port,
      input stall_journal,
      input stall_router,
      input report,
      input reject,
      input reject_reason,
      input fill,
      input md_update
  );

endinterface
