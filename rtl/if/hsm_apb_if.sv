// ============================================================================
// hsm_apb_if.sv : APB4 register access
// ============================================================================

interface hsm_apb_if;

  import hsm_pkg::*;

  logic [APB_ADDR_W-1:0] paddr;
  logic [           2:0] pprot;
  logic                  psel;
  logic                  penable;
  logic                  pwrite;
  logic [APB_DATA_W-1:0] pwdata;
  logic [           3:0] pstrb;
  logic                  pready;
  logic [APB_DATA_W-1:0] prdata;
  logic                  pslverr;

  modport requester(
      output paddr,
      output pprot,
      output psel,
      output penable,
      output pwrite,
      output pwdata,
      output pstrb,
      input pready,
      input prdata,
      input pslverr
  );

  modport completer(
      input paddr,
      input pprot,
      input psel,
      input penable,
      input pwrite,
      input pwdata,
      input pstrb,
      output pready,
      output prdata,
      output pslverr
  );

endinterface
