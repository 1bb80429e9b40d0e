// ============================================================================
// hsm_implied_pick_chk.sv : slot pick of the tops step
// ============================================================================

module hsm_implied_pick_chk
  import hsm_pkg::*;
#(
    parameter int SLOTS        = RELATION_SLOTS,
    parameter int SLOT_INDEX_W = $clog2(SLOTS)
) (
    input logic                    clk,
    input logic                    rst_n,
    input logic [       SLOTS-1:0] pool,
    input logic [SLOT_INDEX_W-1:0] rank_slot[SLOTS],
    input logic                    found    [    2],
    input logic [SLOT_INDEX_W-1:0] slot     [    2],
    input logic [       SLOTS-1:0] rest,
    input logic                    few
);

  localparam int COUNT_W = $clog2(SLOTS + 1);

  // Reference pick, lowest ranks first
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
  // Outputs
  // ==========================================================================

  a_found_first :
  assert property (@(posedge clk) disable iff (!rst_n) found[0] == (count > COUNT_W'(0)))
  else $error("pick found flag 0 disagrees with the pool");

  a_found_second :
  assert property (@(posedge clk) disable iff (!rst_n) found[1] == (count > COUNT_W'(1)))
  else $error("pick found flag 1 disagrees with the pool");

  a_slot_first :
  assert property (@(posedge clk) disable iff (!rst_n) slot[0] == head_slot[0])
  else $error("pick slot 0 is not that of the lowest rank");

  a_slot_second :
  assert property (@(posedge clk) disable iff (!rst_n) slot[1] == head_slot[1])
  else $error("pick slot 1 is not that of the second lowest rank");

  a_rest :
  assert property (@(posedge clk) disable iff (!rst_n) rest == head_rest)
  else $error("pick rest is not the pool without its two lowest ranks");

  a_few :
  assert property (@(posedge clk) disable iff (!rst_n) few == (count <= COUNT_W'(4)))
  else $error("pick few flag disagrees with the pool");

endmodule
