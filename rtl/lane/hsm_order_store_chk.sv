// ============================================================================
// hsm_order_store_chk.sv : exclusive slot ownership in the order store
// ============================================================================

module hsm_order_store_chk (
    input logic clk,
    input logic rst_n,
    input logic alloc_take,
    input logic alloc_valid,
    input logic alloc_slot_valid,
    input logic valid_set,
    input logic valid_clear,
    input logic same_slot,
    input logic free_push,
    input logic free_slot_valid
);

  a_alloc_available :
  assert property (@(posedge clk) disable iff (!rst_n) alloc_take |-> alloc_valid)
  else $error("slot taken while none is free");

  a_alloc_exclusive :
  assert property (@(posedge clk) disable iff (!rst_n) alloc_take |-> !alloc_slot_valid)
  else $error("slot handed out while it holds an order");

  a_flag_once :
  assert property (@(posedge clk) disable iff (!rst_n) !(valid_set && valid_clear && same_slot))
  else $error("valid flag set and cleared in one cycle");

  // A slot is released only together with the clear of its flag, or when it
  // never rested
  a_free_released :
  assert property (@(posedge clk) disable iff (!rst_n) free_push |-> !free_slot_valid || valid_clear)
  else $error("slot released while it still holds an order");

endmodule
