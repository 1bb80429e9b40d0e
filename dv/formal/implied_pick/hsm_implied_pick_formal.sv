// ============================================================================
// hsm_implied_pick_formal.sv : proof harness of the tops step slot pick
// ============================================================================

module hsm_implied_pick_formal #(
    parameter int SLOTS        = 8,
    parameter int SLOT_INDEX_W = $clog2(SLOTS)
) (
    input logic [SLOTS-1:0]                   pool,
    input logic [SLOTS-1:0][SLOT_INDEX_W-1:0] rank_table
);

  localparam int COUNT_W = $clog2(SLOTS + 1);

  // ==========================================================================
  // Pick under proof
  // ==========================================================================

  logic [SLOT_INDEX_W-1:0] rank_slot[SLOTS];
  logic                    found    [2];
  logic [SLOT_INDEX_W-1:0] slot     [2];
  logic [       SLOTS-1:0] rest;
  logic                    few;

  for (genvar r = 0; r < SLOTS; r++) begin : g_rank
    assign rank_slot[r] = rank_table[r];
  end

  hsm_implied_pick #(
      .SLOTS       (SLOTS),
      .SLOT_INDEX_W(SLOT_INDEX_W)
  ) u_pick (
      .pool     (pool),
      .rank_slot(rank_slot),
      .found    (found),
      .slot     (slot),
      .rest     (rest),
      .few      (few)
  );

  // ==========================================================================
  // Reference pick
  // ==========================================================================

  logic [     COUNT_W-1:0] count;
  logic [SLOT_INDEX_W-1:0] head_slot[2];
  logic [       SLOTS-1:0] head_rest;

  hsm_implied_pick_ref #(
      .SLOTS       (SLOTS),
      .SLOT_INDEX_W(SLOT_INDEX_W),
      .COUNT_W     (COUNT_W)
  ) u_ref (
      .pool     (pool),
      .rank_slot(rank_slot),
      .count    (count),
      .slot     (head_slot),
      .rest     (head_rest)
  );

  // ==========================================================================
  // Properties
  // ==========================================================================

  always_comb begin
    p_found_first : assert (found[0] == (count > COUNT_W'(0)));
    p_found_second : assert (found[1] == (count > COUNT_W'(1)));
    p_slot_first : assert (slot[0] == head_slot[0]);
    p_slot_second : assert (slot[1] == head_slot[1]);
    p_rest : assert (rest == head_rest);
    p_few : assert (few == (count <= COUNT_W'(4)));
  end

endmodule
