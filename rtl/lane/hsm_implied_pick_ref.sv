// ============================================================================
// hsm_implied_pick_ref.sv : reference slot pick for checks and proofs
// ============================================================================

module hsm_implied_pick_ref #(
    parameter int SLOTS        = 64,
    parameter int SLOT_INDEX_W = $clog2(SLOTS),
    parameter int COUNT_W      = $clog2(SLOTS + 1)
) (
    input  logic [       SLOTS-1:0] pool,
    input  logic [SLOT_INDEX_W-1:0] rank_slot[SLOTS],
    output logic [     COUNT_W-1:0] count,
    output logic [SLOT_INDEX_W-1:0] slot     [    2],
    output logic [       SLOTS-1:0] rest
);

  // Walk from rank 0 upward
  always_comb begin
    count   = '0;
    slot[0] = '0;
    slot[1] = '0;
    rest    = pool;
    for (int r = 0; r < SLOTS; r++) begin
      if (pool[r]) begin
        if (count == COUNT_W'(0)) begin
          slot[0] = rank_slot[r];
          rest[r] = 1'b0;
        end else if (count == COUNT_W'(1)) begin
          slot[1] = rank_slot[r];
          rest[r] = 1'b0;
        end
        count = count + COUNT_W'(1);
      end
    end
  end

endmodule
