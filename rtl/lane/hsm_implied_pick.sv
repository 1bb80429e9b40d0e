// ============================================================================
// hsm_implied_pick.sv : two lowest pooled ranks and their slots
// ============================================================================

module hsm_implied_pick #(
    parameter int SLOTS        = 64,
    parameter int SLOT_INDEX_W = $clog2(SLOTS)
) (
    input  logic [       SLOTS-1:0] pool,
    input  logic [SLOT_INDEX_W-1:0] rank_slot[SLOTS],
    output logic                    found    [    2],
    output logic [SLOT_INDEX_W-1:0] slot     [    2],
    output logic [       SLOTS-1:0] rest,
    output logic                    few
);

  localparam int LEVELS = $clog2(SLOTS);
  localparam int HEADS = 2;
  localparam int FEW_LIMIT = 4;
  localparam int COUNT_TOP = FEW_LIMIT + 1;

  // ==========================================================================
  // Ranks below
  // ==========================================================================

  // Flags of at least one and at least two pooled ranks below each rank.
  // Level l + 1 joins each rank with the rank 2^l lower, so every level is
  // one OR and one AND-OR, where a saturating count would need adders.
  logic [SLOTS-1:0] one_below[LEVELS+1]  /*verilator split_var*/;
  logic [SLOTS-1:0] two_below[LEVELS+1]  /*verilator split_var*/;

  assign one_below[0] = pool << 1;
  assign two_below[0] = '0;

  for (genvar l = 0; l < LEVELS; l++) begin : g_level
    localparam int SPAN = 1 << l;

    logic [SLOTS-1:0] one_lower;
    logic [SLOTS-1:0] two_lower;

    assign one_lower      = one_below[l] << SPAN;
    assign two_lower      = two_below[l] << SPAN;
    assign one_below[l+1] = one_below[l] | one_lower;
    assign two_below[l+1] = two_below[l] | two_lower | (one_below[l] & one_lower);
  end

  // ==========================================================================
  // Heads and rest
  // ==========================================================================

  logic [SLOTS-1:0] head[HEADS];

  assign head[0] = pool & ~one_below[LEVELS];
  assign head[1] = pool & one_below[LEVELS] & ~two_below[LEVELS];
  assign rest    = pool & two_below[LEVELS];

  // Slot of each head, zero without a head
  for (genvar k = 0; k < HEADS; k++) begin : g_head
    always_comb begin
      slot[k] = '0;
      for (int r = 0; r < SLOTS; r++) begin
        slot[k] = slot[k] | (rank_slot[r] & {SLOT_INDEX_W{head[k][r]}});
      end
    end
  end

  // ==========================================================================
  // Pool count
  // ==========================================================================

  // Bit i of a count is set for at least i ranks, up to COUNT_TOP
  typedef logic [COUNT_TOP:1] count_t;

  function automatic count_t count_join(count_t low, count_t high);
    logic   [COUNT_TOP:0] low_at_least;
    logic   [COUNT_TOP:0] high_at_least;
    count_t               joined;

    low_at_least  = {low, 1'b1};
    high_at_least = {high, 1'b1};
    for (int i = 1; i <= COUNT_TOP; i++) begin
      joined[i] = 1'b0;
      for (int j = 0; j <= i; j++) begin
        joined[i] = joined[i] | (low_at_least[j] & high_at_least[i-j]);
      end
    end
    return joined;
  endfunction

  // Node n joins nodes 2n and 2n+1, and the leaves are nodes SLOTS to
  // 2 SLOTS - 1
  count_t node[2*SLOTS];

  for (genvar r = 0; r < SLOTS; r++) begin : g_leaves
    assign node[SLOTS+r] = count_t'(pool[r]);
  end

  for (genvar n = 1; n < SLOTS; n++) begin : g_nodes
    assign node[n] = count_join(node[2*n], node[2*n+1]);
  end

  assign node[0]  = '0;
  assign found[0] = node[1][1];
  assign found[1] = node[1][2];
  assign few      = !node[1][COUNT_TOP];

endmodule
