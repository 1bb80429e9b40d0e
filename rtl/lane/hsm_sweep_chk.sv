// ============================================================================
// hsm_sweep_chk.sv : implied fill engine invariants
// ============================================================================

module hsm_sweep_chk
  import hsm_pkg::*;
(
    input logic                     clk,
    input logic                     rst_n,
    input logic                     go,
    input logic                     start,
    input logic                     owned,
    input logic [LOCAL_INSTR_W-1:0] cand_instr,
    input logic [LOCAL_INSTR_W-1:0] aggressor_instr,
    input logic                     requests,
    input logic                     emit,
    input logic                     latch,
    input logic                     trusted,
    input logic                     cand_valid,
    input logic                     cand_reach,
    input logic                     cand_ahead,
    input logic                     fill,
    input logic [        QTY_W-1:0] qty,
    input logic [        QTY_W-1:0] remaining,
    input logic [        QTY_W-1:0] shown_a,
    input logic [        QTY_W-1:0] shown_b,
    input logic [              1:0] head_reads,
    input logic [              1:0] links_pending,
    input logic                     done,
    input logic                     jobs_idle,
    input logic [              3:0] pending,
    input logic                     free_push,
    input logic                     free_second,
    input logic                     free_first_pending
);

  // ==========================================================================
  // Book ports and events
  // ==========================================================================

  a_owned :
  assert property (@(posedge clk) disable iff (!rst_n) requests || emit |-> owned)
  else $error("implied engine uses the book ports while the sweep does not hand them over");

  a_emit_go :
  assert property (@(posedge clk) disable iff (!rst_n) emit |-> go)
  else $error("implied event emitted without room");

  a_done_idle :
  assert property (@(posedge clk) disable iff (!rst_n) done |-> jobs_idle)
  else $error("implied run ended with book writes left over");

  a_done_reported :
  assert property (@(posedge clk) disable iff (!rst_n) done |-> pending == '0)
  else $error("implied run ended with source level events held back");

  // ==========================================================================
  // Candidate and fill
  // ==========================================================================

  // The candidate is asked for by the command's lookup instrument, which
  // must be the aggressor's for the whole run
  a_cand_instr :
  assert property (@(posedge clk) disable iff (!rst_n)
      start || owned |-> cand_instr == aggressor_instr)
  else $error("implied candidate asked for another instrument than the aggressor's");

  a_trusted :
  assert property (@(posedge clk) disable iff (!rst_n) latch |-> trusted)
  else $error("implied candidate taken before it reflects the book");

  a_candidate :
  assert property (@(posedge clk) disable iff (!rst_n)
      latch |-> cand_valid && cand_reach && cand_ahead)
  else $error("implied candidate taken beyond the limit or behind the real level");

  // The quantity is picked from compares taken at the record captures, so
  // it is compared here with the held values
  a_fill_qty :
  assert property (@(posedge clk) disable iff (!rst_n)
      fill |-> (qty != '0) && (qty <= remaining) && (qty <= shown_a) && (qty <= shown_b) &&
      ((qty == remaining) || (qty == shown_a) || (qty == shown_b)))
  else
    $error(
        "implied fill of %0d against %0d remaining and heads of %0d and %0d",
        qty,
        remaining,
        shown_a,
        shown_b
    );

  a_head_after_links :
  assert property (@(posedge clk) disable iff (!rst_n) (head_reads & links_pending) == '0)
  else $error("source head read before the writes that change it are posted");

  a_free_order :
  assert property (@(posedge clk) disable iff (!rst_n)
      free_push && free_second |-> !free_first_pending)
  else $error("slot of source B freed ahead of source A");

endmodule
