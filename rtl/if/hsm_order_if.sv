// ============================================================================
// hsm_order_if.sv : merger order FIFO write, one entry per message
// ============================================================================

interface hsm_order_if;

  import hsm_pkg::*;

  logic         valid;
  logic         ready;
  order_entry_t entry;

  modport router(output valid, input ready, output entry);

  modport merger(input valid, output ready, input entry);

endinterface
