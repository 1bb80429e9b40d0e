// ============================================================================
// hsm_csr_counters.sv : engine, port and lane counters
// ============================================================================

module hsm_csr_counters
  import hsm_pkg::*;
#(
    parameter int NUM_LANES    = FULL_LANES,
    parameter int LANE_SLOTS   = FULL_LANE_SLOTS,
    parameter int NUM_COUNTERS = 13,
    parameter int PORT_VALUES  = 4,
    parameter int LANE_ENTRIES = 8
) (
    input  logic                  clk,
    input  logic                  rst_n,
           hsm_stat_if.csr        stat,
    output logic           [63:0] count_value[NUM_COUNTERS],
    output logic           [63:0] port_value [   NUM_PORTS][ PORT_VALUES],
    output logic           [63:0] lane_value [   MAX_LANES][LANE_ENTRIES]
);

  // ==========================================================================
  // Layout
  // ==========================================================================

  localparam int LANE_COUNTERS = 4;
  localparam int LANE_VALUES = 6;
  localparam int LANE_RESTING = 4;
  localparam int LANE_FREE = 5;
  localparam int PORT_EVENTS = NUM_PORTS * PORT_VALUES;
  localparam int LANE_EVENTS = NUM_LANES * LANE_COUNTERS;
  localparam int RESTING_W = $clog2(MAX_LANE_SLOTS + 1);

  logic [NUM_COUNTERS-1:0] count_event;
  logic [NUM_COUNTERS-1:0] count_event_q;
  logic                    event_any;
  logic [ PORT_EVENTS-1:0] port_event;
  logic [ PORT_EVENTS-1:0] port_event_q;
  logic [ LANE_EVENTS-1:0] lane_event;
  logic [ LANE_EVENTS-1:0] lane_event_q;

  // ==========================================================================
  // Engine counters
  // ==========================================================================

  assign count_event = {
    stat.mir_dropped,
    stat.mir_discard,
    stat.mir_compared,
    stat.mir_interval,
    stat.mir_record,
    stat.md_update,
    stat.fill,
    stat.reject,
    stat.report,
    stat.stall_router,
    stat.stall_journal,
    stat.late,
    stat.released
  };

  // Events are registered first, so every counter starts at a register.
  // Every event register shares one enable and so one clock gate, which
  // stays shut while no event is pending. One enable a bit gets no gate.
  assign event_any = (count_event_q != '0) || (count_event != '0)
                  || (port_event_q != '0) || (port_event != '0)
                  || (lane_event_q != '0) || (lane_event != '0);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      count_event_q <= '0;
      port_event_q  <= '0;
      lane_event_q  <= '0;
    end else if (event_any) begin
      count_event_q <= count_event;
      port_event_q  <= port_event;
      lane_event_q  <= lane_event;
    end
  end

  for (genvar c = 0; c < NUM_COUNTERS; c++) begin : g_counter
    hsm_count64 u_count (
        .clk  (clk),
        .rst_n(rst_n),
        .step (count_event_q[c]),
        .value(count_value[c])
    );
  end

  // ==========================================================================
  // Port counters
  // ==========================================================================

  // Accepted, rejected, throttled and late, in address order
  for (genvar p = 0; p < NUM_PORTS; p++) begin : g_port_count
    assign port_event[p*PORT_VALUES+:PORT_VALUES] = {
      stat.late && (stat.late_port == PORT_W'(p)),
      stat.port_throttled[p],
      stat.port_rejected[p],
      stat.port_accepted[p]
    };

    for (genvar k = 0; k < PORT_VALUES; k++) begin : g_value
      hsm_count64 u_count (
          .clk  (clk),
          .rst_n(rst_n),
          .step (port_event_q[p*PORT_VALUES+k]),
          .value(port_value[p][k])
      );
    end
  end

  // ==========================================================================
  // Lane counters
  // ==========================================================================

  // Adds, cancels, fills and uncrosses, then resting orders and free slots
  for (genvar l = 0; l < MAX_LANES; l++) begin : g_lane_count
    if (l < NUM_LANES) begin : g_present
      logic [RESTING_W-1:0] resting_q;
      logic [RESTING_W-1:0] free_q;

      assign lane_event[l*LANE_COUNTERS+:LANE_COUNTERS] = {
        stat.lane_uncross[l], stat.lane_fill[l], stat.lane_cancel[l], stat.lane_add[l]
      };

      for (genvar k = 0; k < LANE_COUNTERS; k++) begin : g_value
        hsm_count64 u_count (
            .clk  (clk),
            .rst_n(rst_n),
            .step (lane_event_q[l*LANE_COUNTERS+k]),
            .value(lane_value[l][k])
        );
      end

      // The copies load on a change of the lane's count. Synthesis drops
      // an enable that only compares a register with its own next value, so
      // the gate is placed here. It is open in reset for the synchronous reset.
      logic resting_load;
      logic resting_clk;

      assign resting_load = resting_q != stat.lane_resting[l];

      hsm_clock_gate u_resting_gate (
          .clk      (clk),
          .enable   (resting_load || !rst_n),
          .gated_clk(resting_clk)
      );

      always_ff @(posedge resting_clk) begin
        if (!rst_n) begin
          resting_q <= '0;
          free_q    <= RESTING_W'(LANE_SLOTS);
        end else if (resting_load) begin
          resting_q <= stat.lane_resting[l];
          free_q    <= RESTING_W'(LANE_SLOTS) - stat.lane_resting[l];
        end
      end

      assign lane_value[l][LANE_RESTING] = 64'(resting_q);
      assign lane_value[l][LANE_FREE]    = 64'(free_q);

      for (genvar k = LANE_VALUES; k < LANE_ENTRIES; k++) begin : g_unused
        assign lane_value[l][k] = '0;
      end
    end else begin : g_absent
      for (genvar k = 0; k < LANE_ENTRIES; k++) begin : g_value
        assign lane_value[l][k] = '0;
      end

      logic unused_lane;
      assign unused_lane = ^{
        stat.lane_add[l],
        stat.lane_cancel[l],
        stat.lane_fill[l],
        stat.lane_uncross[l],
        stat.lane_resting[l]
      };
    end
  end

  logic unused_reason;
  assign unused_reason = ^stat.reject_reason;

endmodule
