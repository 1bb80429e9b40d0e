// ============================================================================
// hsm_free_queue_chk.sv : free-slot queue bounds and moves
// ============================================================================

module hsm_free_queue_chk #(
    parameter int TAIL_DEPTH   = 10,
    parameter int WORDS        = 16,
    parameter int TAIL_COUNT_W = 4,
    parameter int WORD_COUNT_W = 5
) (
    input logic                    clk,
    input logic                    rst_n,
    input logic                    pop,
    input logic                    out_valid,
    input logic                    refill,
    input logic                    spill,
    input logic [TAIL_COUNT_W-1:0] tail_count,
    input logic [WORD_COUNT_W-1:0] words
);

  a_pop_valid :
  assert property (@(posedge clk) disable iff (!rst_n) pop |-> out_valid)
  else $error("free slot taken from an empty queue");

  a_tail_bound :
  assert property (@(posedge clk) disable iff (!rst_n) tail_count <= TAIL_COUNT_W'(TAIL_DEPTH))
  else $error("free-queue tail buffer overflow");

  a_word_bound :
  assert property (@(posedge clk) disable iff (!rst_n) words <= WORD_COUNT_W'(WORDS))
  else $error("free-queue RAM overflow");

  a_one_access :
  assert property (@(posedge clk) disable iff (!rst_n) !(refill && spill))
  else $error("free-queue refill and spill in one cycle");

endmodule
