// ============================================================================
// hsm_out_merger_fifo_chk.sv : two-wide FIFO bounds and order checks
// ============================================================================

module hsm_out_merger_fifo_chk #(
    parameter int WIDTH   = 32,
    parameter int DEPTH   = 4,
    parameter int COUNT_W = 3
) (
    input logic               clk,
    input logic               rst_n,
    input logic               push_first,
    input logic               push_second,
    input logic               valid_first,
    input logic               valid_second,
    input logic               pop_first,
    input logic               pop_second,
    input logic [  WIDTH-1:0] out_first,
    input logic [COUNT_W-1:0] count
);

  a_bound :
  assert property (@(posedge clk) disable iff (!rst_n) count <= COUNT_W'(DEPTH))
  else $error("FIFO count above capacity");

  a_second_push_paired :
  assert property (@(posedge clk) disable iff (!rst_n) push_second |-> push_first)
  else $error("second entry written without the first");

  a_second_pop_paired :
  assert property (@(posedge clk) disable iff (!rst_n) pop_second |-> pop_first)
  else $error("second entry read without the first");

  a_no_overflow :
  assert property (@(posedge clk) disable iff (!rst_n)
      32'(count) + 32'(push_first) + 32'(push_second) <= DEPTH)
  else $error("FIFO written beyond its room");

  a_no_underflow :
  assert property (@(posedge clk) disable iff (!rst_n)
      (pop_first |-> valid_first) and (pop_second |-> valid_second))
  else $error("FIFO read beyond its count");

  a_head_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      valid_first && !pop_first |=> valid_first && $stable(
      out_first
  ))
  else $error("FIFO head changes while not taken");

  a_known_controls :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(
      {push_first, push_second, pop_first, pop_second}
  ))
  else $error("FIFO handshake unknown");

endmodule
