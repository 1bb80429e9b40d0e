// ============================================================================
// hsm_uncross_chk.sv : uncross engine invariants
// ============================================================================

module hsm_uncross_chk
  import hsm_pkg::*;
(
    input logic               clk,
    input logic               rst_n,
    input logic               start,
    input logic               idle,
    input logic               ending,
    input logic               search_start,
    input logic               search_busy,
    input logic               result_valid,
    input logic               gather_idle,
    input logic               gather_push,
    input logic               gather_room,
    input logic               done,
    input logic               fill,
    input logic [  QTY_W-1:0] fill_qty,
    input logic [TOTAL_W-1:0] left,
    input logic [        8:0] volume_high,
    input logic               row_found,
    input logic               empty_step,
    input logic               level_read,
    input logic               to_level,
    input logic               bit_clear,
    input logic               to_empty,
    input logic               record_read,
    input logic               engine_read,
    input logic               level_head,
    input logic [ SLOT_W-1:0] record_slot,
    input logic [ SLOT_W-1:0] engine_slot,
    input logic               slot_clear,
    input logic               engine_clear
);

  a_start_idle :
  assert property (@(posedge clk) disable iff (!rst_n) start |-> idle || ending)
  else $error("uncross started while busy");

  a_search_free :
  assert property (@(posedge clk) disable iff (!rst_n) search_start |-> !search_busy)
  else $error("price search started while busy");

  a_gather_drained :
  assert property (@(posedge clk) disable iff (!rst_n) result_valid |-> gather_idle)
  else $error("price search answered before the level totals were taken");

  a_gather_room :
  assert property (@(posedge clk) disable iff (!rst_n) gather_push |-> gather_room)
  else $error("level total pushed into a full quad FIFO");

  a_volume_width :
  assert property (@(posedge clk) disable iff (!rst_n) result_valid |=> volume_high == '0)
  else $error("uncross volume above the 32-bit total");

  a_fill_within_volume :
  assert property (@(posedge clk) disable iff (!rst_n)
      fill |-> (fill_qty != '0) && (TOTAL_W'(fill_qty) <= left))
  else $error("uncross fill outside the volume left");

  a_next_level :
  assert property (@(posedge clk) disable iff (!rst_n) empty_step |-> row_found)
  else $error("uncross volume left with no level behind the emptied one");

  a_level_read :
  assert property (@(posedge clk) disable iff (!rst_n) level_read == to_level)
  else $error("uncross level read does not match the move to S_LEVEL");

  a_bit_clear :
  assert property (@(posedge clk) disable iff (!rst_n) bit_clear == to_empty)
  else $error("uncross bitmap clear does not match the move to S_EMPTY");

  a_record_read :
  assert property (@(posedge clk) disable iff (!rst_n) record_read == engine_read)
  else $error("uncross record read does not match the engine");

  a_record_slot :
  assert property (@(posedge clk) disable iff (!rst_n)
      record_read && !level_head |-> record_slot == engine_slot)
  else $error("uncross record address does not match the engine");

  a_slot_clear :
  assert property (@(posedge clk) disable iff (!rst_n) slot_clear == engine_clear)
  else $error("uncross valid flag clear does not match the engine");

  a_done_once :
  assert property (@(posedge clk) disable iff (!rst_n) done && !start |=> idle)
  else $error("uncross engine not idle after done");

endmodule
