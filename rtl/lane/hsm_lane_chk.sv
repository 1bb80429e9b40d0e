// ============================================================================
// hsm_lane_chk.sv : lane handshakes and engine invariants
// ============================================================================

module hsm_lane_chk
  import hsm_pkg::*;
#(
    parameter int LANE_SLOTS  = 4096,
    parameter int OUT_RESERVE = 5
) (
    input logic clk,
    input logic rst_n,
    input logic cmd_valid,
    input logic cmd_ready,
    input logic in_valid,
    input logic in_ready,
    input logic out_push,
    input logic out_room,
    input logic out_ready,
    input logic evt_valid,
    input logic evt_ready,
    input event_t evt,
    input logic emit,
    input logic sweep_emit,
    input logic cancel_emit,
    input logic uncross_emit,
    input logic post_valid,
    input logic post_emit,
    input logic quiet,
    input logic cancel_start,
    input logic cancel_idle,
    input logic cancel_done,
    input logic [4:0] record_reads,
    input logic [4:0] record_writes,
    input logic [5:0] level_reads,
    input logic [4:0] level_writes,
    input logic [3:0] best_writes,
    input logic row_write_meets,
    input logic row_write_own_level,
    input logic best_lookup,
    input logic engine_best_write,
    input logic [3:0] bit_writes,
    input logic [2:0] owner_flags,
    input logic trailing_best_write,
    input logic order_check,
    input logic [4:0] order_checks_agree,
    input logic alloc_take,
    input logic [SLOT_W-1:0] alloc_slot,
    input logic [GEN_W-1:0] alloc_gen,
    input logic free_push,
    input logic [SLOT_W-1:0] free_slot,
    input logic [GEN_W-1:0] free_gen,
    input logic tops_waiting,
    input logic tops_start,
    input logic tops_owns,
    input logic tops_done,
    input logic book_settled,
    input logic book_write,
    input logic [3:0] queue_count,
    input logic queue_push,
    input logic queue_accept,
    input logic [3:0] queue_marks,
    input logic queue_turn,
    input logic queue_pop,
    input logic step_go
);

  localparam int QUEUE_DEPTH = 8;

  a_command_held :
  assert property (@(posedge clk) disable iff (!rst_n) cmd_valid && !cmd_ready |=> cmd_valid)
  else $error("lane command withdrawn before it was taken");

  a_event_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      evt_valid && !evt_ready |=> evt_valid && $stable(
      evt
  ))
  else $error("lane event changed before it was taken");

  a_event_room :
  assert property (@(posedge clk) disable iff (!rst_n) out_push |-> out_ready)
  else $error("lane event pushed into a full FIFO");

  a_command_pop :
  assert property (@(posedge clk) disable iff (!rst_n) in_ready |-> in_valid)
  else $error("lane command taken while none is shown");

  // Pushes since the last cycle that saw the reserve free, counted without
  // the pops, so the FIFO cannot overflow whatever the backpressure
  logic [3:0] burst;
  logic [3:0] burst_next;

  assign burst_next = (out_room ? 4'd0 : burst) + 4'(out_push);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      burst <= '0;
    end else if (burst != burst_next) begin
      burst <= (burst_next > 4'd8) ? 4'd8 : burst_next;
    end
  end

  a_event_burst :
  assert property (@(posedge clk) disable iff (!rst_n) burst_next <= 4'(OUT_RESERVE))
  else $error("%0d events pushed since the reserve was last free", burst_next);

  a_one_event :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(
      {emit, sweep_emit, cancel_emit, uncross_emit, post_valid && post_emit}
  ))
  else $error("two lane engines emit in one cycle");

  a_trailing_alone :
  assert property (@(posedge clk) disable iff (!rst_n) post_valid |-> quiet)
  else $error("trailing stage runs beside a state that writes");

  a_known_handshake :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(
      {cmd_ready, evt_valid, out_push}
  ))
  else $error("lane handshake unknown");

  // Engines and the trailing stage share the book ports without arbitration
  a_one_record_read :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(record_reads))
  else $error("two record reads in one cycle");

  a_one_record_write :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(record_writes))
  else $error("two record writes in one cycle");

  a_one_level_read :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(level_reads))
  else $error("two level reads in one cycle");

  a_one_level_write :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(level_writes))
  else $error("two level writes in one cycle");

  a_one_best_write :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(best_writes))
  else $error("two best-price writes in one cycle");

  a_row_write :
  assert property (@(posedge clk) disable iff (!rst_n) row_write_meets |-> row_write_own_level)
  else $error("bitmap row read beside a write of another level of that row");

  // The best-price lookup forwards only the trailing stage's write, and the
  // bit write fields follow the owner flags
  a_best_forward :
  assert property (@(posedge clk) disable iff (!rst_n) best_lookup |-> !engine_best_write)
  else $error("engine best-price write beside a lookup");

  // The book mux selects the bitmap, level and best-price write fields by
  // the owner flags and lets the trailing stage override the last two. The
  // engine owners are in the order of bit_writes, best_writes and the
  // engine bits of level_writes.
  logic [3:0] engine_owner;

  assign engine_owner = {!(|owner_flags), owner_flags};

  a_bit_owner :
  assert property (@(posedge clk) disable iff (!rst_n) (bit_writes & ~engine_owner) == '0)
  else $error("bitmap write by an engine that does not own the book");

  a_one_owner :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(owner_flags))
  else $error("two engines own the book (%b)", owner_flags);

  a_level_owner :
  assert property (@(posedge clk) disable iff (!rst_n) (level_writes[4:1] & ~engine_owner) == '0)
  else $error("level write by an engine that does not own the book");

  a_best_owner :
  assert property (@(posedge clk) disable iff (!rst_n) (best_writes & ~engine_owner) == '0)
  else $error("best-price write by an engine that does not own the book");

  a_trailing_best :
  assert property (@(posedge clk) disable iff (!rst_n) !(trailing_best_write && engine_best_write))
  else $error("trailing-stage best-price write beside an engine write");

  // The order checks are compared in the capture cycle and held. A record
  // that was not read holds unknown bits, so the checks are compared with
  // their unknowns.
  a_order_checks :
  assert property (@(posedge clk) disable iff (!rst_n) order_check |-> &order_checks_agree)
  else $error("held cancel checks differ from the record (%b)", order_checks_agree);

  // Tops step, read only and alone. A command is taken only in the cycle
  // that ends it, which writes nothing.
  a_tops_wait :
  assert property (@(posedge clk) disable iff (!rst_n) tops_waiting && !post_valid |-> !book_write)
  else $error("book written while the tops step waits");

  a_tops_settled :
  assert property (@(posedge clk) disable iff (!rst_n) tops_start |-> book_settled && !post_valid)
  else $error("tops step started before the book settled");

  a_tops_read_only :
  assert property (@(posedge clk) disable iff (!rst_n) tops_owns |-> !book_write && !post_valid)
  else $error("book written during the tops step");

  a_tops_alone :
  assert property (@(posedge clk) disable iff (!rst_n) tops_owns && !tops_done |-> !in_ready)
  else $error("command taken during the tops step");

  // Event queue behind a tops step
  a_queue_bound :
  assert property (@(posedge clk) disable iff (!rst_n) queue_count <= 4'(QUEUE_DEPTH))
  else $error("event queue holds %0d entries", queue_count);

  a_queue_taken :
  assert property (@(posedge clk) disable iff (!rst_n) queue_push |-> queue_accept)
  else $error("event pushed into a full queue");

  a_queue_marks :
  assert property (@(posedge clk) disable iff (!rst_n) queue_marks <= queue_count)
  else $error("%0d step marks queued in %0d entries", queue_marks, queue_count);

  // A step beside the next command emits only in its turn, and no entry
  // queued behind its mark leaves before its end
  a_queue_step_order :
  assert property (@(posedge clk) disable iff (!rst_n) !tops_owns && step_go |-> queue_turn)
  else $error("tops step went ahead of the events queued before it");

  a_queue_turn_hold :
  assert property (@(posedge clk) disable iff (!rst_n) queue_turn |-> !queue_pop)
  else $error("queued event left during a tops step turn");

  // A running step and one quick step armed behind it
  a_queue_marks_bound :
  assert property (@(posedge clk) disable iff (!rst_n) 4'(queue_marks) + 4'(queue_turn) <= 4'd2)
  else $error("%0d tops steps outstanding", queue_marks + 4'(queue_turn));

  a_cancel_start :
  assert property (@(posedge clk) disable iff (!rst_n) cancel_start |-> cancel_idle || cancel_done)
  else $error("cancel engine started while busy");

  // ==========================================================================
  // Generation step on release
  // ==========================================================================

  // The store hands a slot back with the generation it was freed with, so
  // the matcher must free every slot with the generation it was given plus
  // one. Together with the store's own checks a generation changes on
  // every reuse.
  localparam int INDEX_W = $clog2(LANE_SLOTS);

  logic [GEN_W-1:0] given_gen[LANE_SLOTS];
  logic [GEN_W-1:0] free_given_gen;

  assign free_given_gen = given_gen[free_slot[INDEX_W-1:0]];

  always_ff @(posedge clk) begin
    if (alloc_take && (32'(alloc_slot) < LANE_SLOTS)) begin
      given_gen[alloc_slot[INDEX_W-1:0]] <= alloc_gen;
    end
  end

  a_free_generation :
  assert property (@(posedge clk) disable iff (!rst_n)
      free_push && (32'(free_slot) < LANE_SLOTS) |->
      free_gen == free_given_gen + 1'b1)
  else $error("slot freed without its generation stepped");

endmodule
