// ============================================================================
// hsm_sweep_implied_held.sv : source level events held to the run end
// ============================================================================

module hsm_sweep_implied_held
  import hsm_pkg::*;
  import hsm_lane_pkg::*;
(
    input  logic                          clk,
    input  logic                          rst_n,
    input  logic                          latch,
    input  logic            [INSTR_W-1:0] cand_spread,
    input  logic            [        1:0] level_change,
    input  logic            [        1:0] refresh_due,
    input  logic            [        1:0] emptied,
    input  implied_source_t               source      [2],
    input  logic            [PRICE_W-1:0] source_price[2],
    input  logic            [TOTAL_W-1:0] visible     [2],
    input  logic                          flush,
    input  logic                          run_end,
    output logic                          held,
    output event_t                        held_event
);

  localparam int RELATIONS = 2;
  localparam int ENTRIES = 2 * RELATIONS;
  localparam int ENTRY_W = $clog2(ENTRIES);

  // ==========================================================================
  // Registers
  // ==========================================================================

  // Relations of the run by spread number, and for each relation and source
  // the last changed level that still holds orders
  logic [RELATIONS-1:0] relation_used, relation_used_n;
  logic [INSTR_W-1:0] relation_spread[RELATIONS];
  logic relation, relation_n;
  logic [ENTRIES-1:0] pending, pending_n;
  logic entry_side[ENTRIES];
  logic [INSTR_W-1:0] entry_instrument[ENTRIES];
  logic [PRICE_W-1:0] entry_price[ENTRIES];
  logic [TOTAL_W-1:0] entry_total[ENTRIES];

  logic relation_first;
  logic [ENTRIES-1:0] order;
  logic [ENTRIES-1:0] pick;
  logic [ENTRY_W-1:0] next_entry;

  // ==========================================================================
  // Relation of a new candidate
  // ==========================================================================

  always_comb begin
    relation_n      = relation;
    relation_used_n = relation_used;
    if (latch) begin
      if (relation_used[0] && (relation_spread[0] == cand_spread)) begin
        relation_n = 1'b0;
      end else if (relation_used[1] && (relation_spread[1] == cand_spread)) begin
        relation_n = 1'b1;
      end else begin
        relation_n = relation_used[0];
      end
      relation_used_n[relation_n] = 1'b1;
    end
    if (run_end) begin
      relation_used_n = '0;
    end
  end

  // ==========================================================================
  // Event order
  // ==========================================================================

  // Relations by spread number, then source A before source B
  assign relation_first = (relation_used == 2'b11) && (relation_spread[1] < relation_spread[0]);
  assign order = relation_first ? {pending[1:0], pending[3:2]} : pending;
  assign pick = order & (~order + 1'b1);

  always_comb begin
    next_entry = '0;
    for (int e = ENTRIES - 1; e >= 0; e--) begin
      if (pick[e]) begin
        next_entry = ENTRY_W'(e) ^ {relation_first, 1'b0};
      end
    end
  end

  assign held = pending != '0;
  assign held_event = level_event(
      entry_side[next_entry],
      entry_instrument[next_entry],
      entry_price[next_entry],
      entry_total[next_entry]
  );

  // A level that emptied has reported at once and leaves its entry
  always_comb begin
    pending_n = pending;
    if (flush) begin
      pending_n[next_entry] = 1'b0;
    end
    for (int s = 0; s < 2; s++) begin
      if (level_change[s]) begin
        pending_n[{relation, 1'(s)}] = !emptied[s];
      end
    end
  end

  // ==========================================================================
  // Registers
  // ==========================================================================

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      pending       <= '0;
      relation_used <= '0;
      relation      <= 1'b0;
    end else if ({pending, relation_used, relation} != {pending_n, relation_used_n, relation_n}) begin
      {pending, relation_used, relation} <= {pending_n, relation_used_n, relation_n};
    end
  end

  for (genvar r = 0; r < RELATIONS; r++) begin : g_relation
    always_ff @(posedge clk) begin
      if (latch && (relation_n == 1'(r))) begin
        relation_spread[r] <= cand_spread;
      end
    end
  end

  // The total follows every change of the level, the refresh of an iceberg
  // included
  for (genvar e = 0; e < ENTRIES; e++) begin : g_entry
    localparam int S = e % 2;
    logic mine;
    assign mine = relation == 1'(e / 2);

    always_ff @(posedge clk) begin
      if (mine && level_change[S]) begin
        entry_side[e]       <= source[S].side;
        entry_instrument[e] <= source[S].instrument;
        entry_price[e]      <= source_price[S];
      end
    end

    always_ff @(posedge clk) begin
      if (mine && (level_change[S] || refresh_due[S])) begin
        entry_total[e] <= visible[S];
      end
    end
  end

endmodule
