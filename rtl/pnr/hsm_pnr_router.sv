// ============================================================================
// hsm_pnr_router.sv : instrument router with flat ports for layout
// ============================================================================

module hsm_pnr_router
  import hsm_pkg::*;
#(
    parameter  int NUM_LANES        = FULL_LANES,
    parameter  int LANE_INSTRUMENTS = FULL_LANE_INSTR,
    localparam int INSTR_TABLE_W    = INSTR_ENTRY_W + 1
) (
    input logic clk,
    input logic rst_n,

    // Sequenced stream
    input  logic     in_valid,
    input  seq_msg_t in_data,
    input  logic     in_journal_ready,
    output logic     in_router_ready,

    // Lane commands
    output logic          [NUM_LANES-1:0]                    lane_valid,
    input  logic          [NUM_LANES-1:0]                    lane_ready,
    output lane_cmd_t     [NUM_LANES-1:0]                    lane_cmd,
    output logic          [NUM_LANES-1:0]                    lane_cfg_write,
    output logic          [NUM_LANES-1:0][LOCAL_INSTR_W-1:0] lane_cfg_local,
    output logic          [NUM_LANES-1:0][      INSTR_W-1:0] lane_cfg_instrument,
    output logic          [NUM_LANES-1:0][      PRICE_W-1:0] lane_cfg_base,
    output logic          [NUM_LANES-1:0]                    lane_cfg_relation,
    output relation_cfg_t [NUM_LANES-1:0]                    lane_cfg_rel,

    // Merger order FIFO
    output logic         order_valid,
    input  logic         order_ready,
    output order_entry_t order_entry,

    // Direct results
    output logic   direct_valid,
    input  logic   direct_ready,
    output event_t direct_evt,

    // Instrument table window
    input  logic                     instr_req,
    input  logic                     instr_write,
    input  logic [      INSTR_W-1:0] instr_addr,
    input  logic [INSTR_TABLE_W-1:0] instr_wdata,
    output logic                     instr_ack,
    output logic [INSTR_TABLE_W-1:0] instr_rdata,

    // Settings and status
    input  logic                 cfg_run,
    input  logic [MAX_LANES-1:0] cfg_lane_enable,
    output logic                 cfg_router_idle,
    output logic [          3:0] cfg_instr_status
);

  hsm_seq_if in ();
  hsm_lane_cmd_if lanes[NUM_LANES] ();
  hsm_order_if order ();
  hsm_event_if direct ();
  hsm_table_if #(
      .ADDR_W(INSTR_W),
      .DATA_W(INSTR_TABLE_W)
  ) instr_table ();
  hsm_cfg_if cfg ();

  // Sequenced stream
  assign in.valid         = in_valid;
  assign in.data          = in_data;
  assign in.journal_ready = in_journal_ready;
  assign in_router_ready  = in.router_ready;

  // Lane commands
  for (genvar l = 0; l < NUM_LANES; l++) begin : g_lane
    assign lane_valid[l]          = lanes[l].valid;
    assign lanes[l].ready         = lane_ready[l];
    assign lane_cmd[l]            = lanes[l].cmd;
    assign lane_cfg_write[l]      = lanes[l].cfg_write;
    assign lane_cfg_local[l]      = lanes[l].cfg_local;
    assign lane_cfg_instrument[l] = lanes[l].cfg_instrument;
    assign lane_cfg_base[l]       = lanes[l].cfg_base;
    assign lane_cfg_relation[l]   = lanes[l].cfg_relation;
    assign lane_cfg_rel[l]        = lanes[l].cfg_rel;
  end

  // Merger order FIFO and direct results
  assign order_valid       = order.valid;
  assign order.ready       = order_ready;
  assign order_entry       = order.entry;
  assign direct_valid      = direct.valid;
  assign direct.ready      = direct_ready;
  assign direct_evt        = direct.evt;

  // Instrument table window
  assign instr_table.req   = instr_req;
  assign instr_table.write = instr_write;
  assign instr_table.addr  = instr_addr;
  assign instr_table.wdata = instr_wdata;
  assign instr_ack         = instr_table.ack;
  assign instr_rdata       = instr_table.rdata;

  // Settings and status
  assign cfg.run           = cfg_run;
  assign cfg.lane_enable   = cfg_lane_enable;
  assign cfg_router_idle   = cfg.router_idle;
  assign cfg_instr_status  = cfg.instr_status;

  hsm_router #(
      .NUM_LANES       (NUM_LANES),
      .LANE_INSTRUMENTS(LANE_INSTRUMENTS)
  ) u_router (
      .clk        (clk),
      .rst_n      (rst_n),
      .in         (in),
      .lanes      (lanes),
      .order      (order),
      .direct     (direct),
      .instr_table(instr_table),
      .cfg        (cfg)
  );

endmodule
