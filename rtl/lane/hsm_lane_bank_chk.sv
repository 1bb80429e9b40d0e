// ============================================================================
// hsm_lane_bank_chk.sv : write queue bounds of a lane RAM bank
// ============================================================================

module hsm_lane_bank_chk #(
    parameter int QUEUE_DEPTH = 4,
    parameter int ROOM_W      = 3
) (
    input logic              clk,
    input logic              rst_n,
    input logic              read,
    input logic              write,
    input logic [ROOM_W-1:0] room
);

  a_queue_room :
  assert property (@(posedge clk) disable iff (!rst_n) write |-> room != '0)
  else $error("write posted into a full bank queue");

  a_room_bound :
  assert property (@(posedge clk) disable iff (!rst_n) room <= ROOM_W'(QUEUE_DEPTH))
  else $error("bank queue room above its depth");

  a_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown({read, write}))
  else $error("bank request unknown");

endmodule
