// ============================================================================
// hsm_fifo_chk.sv : FIFO count bounds and output stability
// ============================================================================

module hsm_fifo_chk #(
    parameter int WIDTH    = 32,
    parameter int CAPACITY = 4,
    parameter int COUNT_W  = 3
) (
    input logic               clk,
    input logic               rst_n,
    input logic               in_valid,
    input logic               in_ready,
    input logic               out_valid,
    input logic               out_ready,
    input logic [  WIDTH-1:0] out_data,
    input logic [COUNT_W-1:0] count
);

  logic push;
  logic pop;

  assign push = in_valid && in_ready;
  assign pop  = out_valid && out_ready;

  a_bound :
  assert property (@(posedge clk) disable iff (!rst_n) count <= COUNT_W'(CAPACITY))
  else $error("FIFO count above capacity");

  a_no_overflow :
  assert property (@(posedge clk) disable iff (!rst_n) (count == COUNT_W'(CAPACITY)) |-> !in_ready)
  else $error("FIFO accepts while full");

  a_no_underflow :
  assert property (@(posedge clk) disable iff (!rst_n) (count == '0) |-> !out_valid)
  else $error("FIFO shows a head while empty");

  a_count_step :
  assert property (@(posedge clk) disable iff (!rst_n) ##1 count == $past(
      count
  ) + COUNT_W'($past(
      push
  )) - COUNT_W'($past(
      pop
  )))
  else $error("FIFO count does not follow push and pop");

  a_head_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      out_valid && !out_ready |=> out_valid && $stable(
      out_data
  ))
  else $error("FIFO head changes while not taken");

  a_known_controls :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown({in_valid, out_ready}))
  else $error("FIFO handshake unknown");

endmodule
