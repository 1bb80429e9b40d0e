// ============================================================================
// hsm_order_store_chk.sv : exclusive slot ownership in the order store
// ============================================================================

module hsm_order_store_chk
  import hsm_pkg::*;
#(
    parameter int LANE_SLOTS = 4096,
    parameter int COUNT_W    = $clog2(LANE_SLOTS + 1)
) (
    input logic               clk,
    input logic               rst_n,
    input logic               alloc_take,
    input logic               alloc_valid,
    input logic               alloc_none,
    input logic [ SLOT_W-1:0] alloc_slot,
    input logic [  GEN_W-1:0] alloc_gen,
    input logic               alloc_slot_valid,
    input logic               valid_set,
    input logic               valid_clear,
    input logic               same_slot,
    input logic               free_push,
    input logic [ SLOT_W-1:0] free_slot,
    input logic [  GEN_W-1:0] free_gen,
    input logic               free_slot_valid,
    input logic [COUNT_W-1:0] occupancy
);

  localparam int INDEX_W = $clog2(LANE_SLOTS);

  // ==========================================================================
  // Reference ownership
  // ==========================================================================

  // Every slot handed out and not yet freed is owned. Freed slots wait in
  // a reference FIFO, oldest first, with the generation they were freed
  // with. The lane checker asserts that the matcher steps it.
  logic               owned           [LANE_SLOTS];
  logic               used            [LANE_SLOTS];
  logic [  GEN_W-1:0] freed_gen       [LANE_SLOTS];
  logic [INDEX_W-1:0] freed           [LANE_SLOTS];
  logic [INDEX_W-1:0] freed_head;
  logic [INDEX_W-1:0] freed_tail;
  logic [COUNT_W-1:0] owned_count;
  logic [COUNT_W-1:0] used_count;
  logic [        1:0] wait_run;
  logic [INDEX_W-1:0] alloc_index;
  logic [INDEX_W-1:0] free_index;
  logic               alloc_inside;
  logic               free_inside;
  logic               waiting;
  logic               alloc_owned;
  logic               alloc_used;
  logic [  GEN_W-1:0] alloc_freed_gen;
  logic [INDEX_W-1:0] oldest;
  logic               free_owned;

  assign alloc_index     = alloc_slot[INDEX_W-1:0];
  assign free_index      = free_slot[INDEX_W-1:0];
  assign alloc_inside    = 32'(alloc_slot) < LANE_SLOTS;
  assign free_inside     = 32'(free_slot) < LANE_SLOTS;
  assign waiting         = !alloc_valid && !alloc_none;

  // Assertions read these words only, not the arrays behind them
  assign alloc_owned     = owned[alloc_index];
  assign alloc_used      = used[alloc_index];
  assign alloc_freed_gen = freed_gen[alloc_index];
  assign oldest          = freed[freed_head];
  assign free_owned      = owned[free_index];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int s = 0; s < LANE_SLOTS; s++) begin
        owned[s] <= 1'b0;
        used[s]  <= 1'b0;
      end
      freed_head  <= '0;
      freed_tail  <= '0;
      owned_count <= '0;
      used_count  <= '0;
      wait_run    <= '0;
    end else begin
      if (alloc_take && alloc_inside) begin
        owned[alloc_index] <= 1'b1;
        used[alloc_index]  <= 1'b1;
        if (used[alloc_index]) begin
          freed_head <= freed_head + 1'b1;
        end else begin
          used_count <= used_count + 1'b1;
        end
      end
      if (free_push && free_inside) begin
        owned[free_index]     <= 1'b0;
        freed_gen[free_index] <= free_gen;
        freed[freed_tail]     <= free_index;
        freed_tail            <= freed_tail + 1'b1;
      end
      owned_count <= owned_count + COUNT_W'(alloc_take) - COUNT_W'(free_push);
      wait_run    <= waiting ? wait_run + 1'b1 : '0;
    end
  end

  // ==========================================================================
  // Matcher side
  // ==========================================================================

  a_alloc_available :
  assert property (@(posedge clk) disable iff (!rst_n) alloc_take |-> alloc_valid)
  else $error("slot taken while none is free");

  a_free_owned :
  assert property (@(posedge clk) disable iff (!rst_n) free_push |-> free_inside && free_owned)
  else $error("slot freed while not held, or freed twice");

  a_flag_once :
  assert property (@(posedge clk) disable iff (!rst_n) !(valid_set && valid_clear && same_slot))
  else $error("valid flag set and cleared in one cycle");

  // A slot is released only together with the clear of its flag, or when it
  // never rested
  a_free_released :
  assert property (@(posedge clk) disable iff (!rst_n) free_push |-> !free_slot_valid || valid_clear)
  else $error("slot released while it still holds an order");

  // ==========================================================================
  // Store side, also proved at 8 slots
  // ==========================================================================

  a_alloc_exclusive :
  assert property (@(posedge clk) disable iff (!rst_n) alloc_take |-> !alloc_slot_valid)
  else $error("slot handed out while it holds an order");

  a_alloc_unowned :
  assert property (@(posedge clk) disable iff (!rst_n) alloc_valid |-> alloc_inside && !alloc_owned)
  else $error("slot offered while it is in use");

  a_fresh_in_order :
  assert property (@(posedge clk) disable iff (!rst_n)
      alloc_take && alloc_inside && !alloc_used |-> alloc_slot == SLOT_W'(used_count))
  else $error("never-used slot handed out out of order");

  a_fresh_first :
  assert property (@(posedge clk) disable iff (!rst_n)
      alloc_take && alloc_inside && alloc_used |-> used_count == COUNT_W'(LANE_SLOTS))
  else $error("freed slot reused while never-used slots remain");

  a_generation_kept :
  assert property (@(posedge clk) disable iff (!rst_n)
      alloc_take && alloc_inside |->
      alloc_gen == (alloc_used ? alloc_freed_gen : '0))
  else $error("slot handed out without the generation it was freed with");

  a_oldest_first :
  assert property (@(posedge clk) disable iff (!rst_n)
      alloc_take && alloc_inside && alloc_used |-> alloc_index == oldest)
  else $error("freed slot reused ahead of an older one");

  a_offer_or_refuse :
  assert property (@(posedge clk) disable iff (!rst_n) !(alloc_valid && alloc_none))
  else $error("slot offered and refused together");

  a_refuse_when_full :
  assert property (@(posedge clk) disable iff (!rst_n)
      alloc_none |-> owned_count == COUNT_W'(LANE_SLOTS))
  else $error("add refused while a slot is free");

  a_refill_wait :
  assert property (@(posedge clk) disable iff (!rst_n) !(waiting && (wait_run == 2'd2)))
  else $error("allocation waited more than two cycles for a refill");

  a_occupancy :
  assert property (@(posedge clk) disable iff (!rst_n) occupancy == owned_count)
  else $error("occupancy differs from the slots held");

  // ==========================================================================
  // Frees of an implied fill, also proved
  // ==========================================================================

  // An implied fill frees its two source slots in consecutive cycles, and
  // the next add can take a slot beside either free
  a_take_not_freed :
  assert property (@(posedge clk) disable iff (!rst_n)
      alloc_take && free_push |-> alloc_slot != free_slot)
  else $error("slot taken in the cycle it is freed");

  c_free_pair :
  cover property (@(posedge clk) disable iff (!rst_n) free_push ##1 free_push);

  c_take_with_free :
  cover property (@(posedge clk) disable iff (!rst_n) alloc_take && free_push);

  c_reuse_with_free :
  cover property (@(posedge clk) disable iff (!rst_n) alloc_take && alloc_used && free_push);

endmodule
