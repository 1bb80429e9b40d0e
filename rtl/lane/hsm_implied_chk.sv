// ============================================================================
// hsm_implied_chk.sv : implied unit handshakes and invariants
// ============================================================================

module hsm_implied_chk
  import hsm_pkg::*;
#(
    parameter int SLOTS        = RELATION_SLOTS,
    parameter int SLOT_INDEX_W = RELATION_SLOT_W
) (
    input logic                        clk,
    input logic                        rst_n,
    input logic                        cfg_relation,
    input logic                        cfg_idle,
    input logic                        go,
    input logic                        tops_start,
    input logic                        quick_arm,
    input logic                        quick_start,
    input logic                        pending,
    input logic                        tops_owns,
    input logic                        tops_done,
    input logic                        tops_fetch,
    input logic                        tops_hold,
    input logic                        tops_hold_next,
    input logic                        source_read,
    input logic                        tops_emit,
    input event_t                      tops_evt,
    input logic                        fetch_read,
    input logic                        fetch_look,
    input logic   [ LOCAL_INSTR_W-1:0] fetch_instr,
    input logic   [ LOCAL_INSTR_W-1:0] best_instr,
    input logic                        marks_clear,
    input logic                        busy,
    input logic                        level_write,
    input logic   [ LOCAL_INSTR_W-1:0] level_instr,
    input logic                        best_write,
    input logic   [ LOCAL_INSTR_W-1:0] best_target,
    input logic                        dirty,
    input logic                        settled,
    input logic                        quiet,
    input logic   [MAX_LANE_INSTR-1:0] related,
    input logic                        slot_used      [SLOTS],
    input logic   [       INSTR_W-1:0] slot_instrument[SLOTS],
    input logic   [  SLOT_INDEX_W-1:0] rank           [SLOTS]
);

  localparam int KEY_W = INSTR_W + 1;

  implied_pair_t pair;
  logic          book_write;
  logic          step_start;

  // A step starts on the engine's request or on its own once armed
  assign step_start = tops_start || quick_start;

  assign pair = event_implied_pair(tops_evt);

  // Book writes that the unit keeps, those of instruments in a relation
  assign book_write = (level_write && related[level_instr]) || (best_write && related[best_target]);

  // Registered history
  logic busy_q;
  logic owns_q;
  logic done_q;
  logic settled_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      busy_q    <= 1'b0;
      owns_q    <= 1'b0;
      done_q    <= 1'b0;
      settled_q <= 1'b0;
    end else begin
      busy_q    <= busy;
      owns_q    <= tops_owns;
      done_q    <= tops_done;
      settled_q <= settled;
    end
  end

  // ==========================================================================
  // Engine side
  // ==========================================================================

  a_cfg_spacing :
  assert property (@(posedge clk) disable iff (!rst_n) cfg_relation |=> !cfg_relation [* 7])
  else $error("relation writes closer than 8 cycles");

  a_cfg_idle :
  assert property (@(posedge clk) disable iff (!rst_n) cfg_relation |-> cfg_idle && !busy)
  else $error("relation write while the unit is busy");

  // The step is busy from its tops_start cycle, which may follow the done
  // cycle of the step before
  a_start_idle :
  assert property (@(posedge clk) disable iff (!rst_n) step_start |-> !busy_q || done_q)
  else $error("tops step started while one runs");

  // A step without the book ports must not need a fetch
  a_start_no_fetch :
  assert property (@(posedge clk) disable iff (!rst_n)
                   (tops_start && !tops_owns) || quick_start |-> !tops_fetch)
  else $error("tops step without the book ports needs a fetch");

  // One quick step waits at most, and the engine asks for no step meanwhile.
  // A write in the cycle of the last read may arm the next one.
  a_quick_arm :
  assert property (@(posedge clk) disable iff (!rst_n) quick_arm |-> !pending || quick_start)
  else $error("quick step armed while another waits");

  a_quick_alone :
  assert property (@(posedge clk) disable iff (!rst_n) tops_start |-> !pending && !quick_arm)
  else $error("tops step asked for beside a quick step");

  // The unit must have seen every write before the step starts. An earlier
  // write that changed nothing the unit keeps is allowed, and settled covers
  // the rest.
  logic write_seen;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      write_seen <= 1'b0;
    end else begin
      write_seen <= book_write;
    end
  end

  a_start_settled :
  assert property (@(posedge clk) disable iff (!rst_n) step_start |-> !write_seen)
  else $error("tops step started over a book write the unit has not seen");

  // The engine asks for a step in the cycle after the unit reported settled
  a_start_flag :
  assert property (@(posedge clk) disable iff (!rst_n) tops_start |-> settled_q)
  else $error("tops step asked for before the unit settled");

  // An owned step keeps the ports to its end, and a step beside the next
  // command never gets them
  a_owned :
  assert property (@(posedge clk) disable iff (!rst_n)
                   busy && busy_q && !done_q |-> tops_owns == owns_q)
  else $error("book ports taken from or given to a running tops step");

  a_hold_free :
  assert property (@(posedge clk) disable iff (!rst_n) tops_owns && !tops_start |-> !tops_hold)
  else $error("owned tops step holds the next command");

  a_hold_step :
  assert property (@(posedge clk) disable iff (!rst_n) tops_hold |-> busy || pending)
  else $error("next command held without a tops step");

  a_hold_next :
  assert property (@(posedge clk) disable iff (!rst_n) tops_hold_next |-> tops_hold)
  else $error("next-cycle hold free while this cycle is held");

  // The tops of a message read the book as the message left it: no book
  // write of the next command comes before a source read of the step
  logic written;

  always_ff @(posedge clk) begin
    if (!rst_n || step_start) begin
      written <= 1'b0;
    end else if (busy && book_write && !written) begin
      written <= 1'b1;
    end
  end

  a_read_unwritten :
  assert property (@(posedge clk) disable iff (!rst_n) source_read && !step_start |-> !written)
  else $error("tops step reads a source after a book write of the next command");

  // A step beside the next command reads its sources first, so its hold
  // ends before its events do. A quick step armed behind it holds on.
  a_hold_first :
  assert property (@(posedge clk) disable iff (!rst_n) tops_done |-> !tops_hold || pending)
  else $error("tops step ended while it still holds the next command");

  // Book writes while the step reads its sources would change them
  a_no_book_write :
  assert property (@(posedge clk) disable iff (!rst_n) (busy && tops_owns) || tops_hold |-> !book_write)
  else $error("book written while a tops step reads its sources");

  a_lookup :
  assert property (@(posedge clk) disable iff (!rst_n) fetch_look |-> best_instr == fetch_instr)
  else $error("best lookup not driven by the fetch");

  // ==========================================================================
  // Tops step
  // ==========================================================================

  a_emit_go :
  assert property (@(posedge clk) disable iff (!rst_n) tops_emit |-> go && busy)
  else $error("implied top emitted without go");

  a_emit_kind :
  assert property (@(posedge clk) disable iff (!rst_n)
                   tops_emit |-> (tops_evt.kind == EVT_IMPLIED_TOP) && !tops_evt.last)
  else $error("implied top event of the wrong kind");

  a_emit_none :
  assert property (@(posedge clk) disable iff (!rst_n)
                   tops_emit |-> (pair.first.exists || ((pair.first.level == '0) &&
                                                        (pair.first.quantity == '0))) &&
                   (!pair.two || pair.second.exists ||
                    ((pair.second.level == '0) && (pair.second.quantity == '0))))
  else $error("implied top of none with a price");

  a_pair_order :
  assert property (@(posedge clk) disable iff (!rst_n)
                   tops_emit && pair.two |-> {pair.first.instrument, pair.first.side} <
                   {pair.second.instrument, pair.second.side})
  else $error("implied tops of one event out of order");

  a_fetch_owned :
  assert property (@(posedge clk) disable iff (!rst_n) fetch_read |-> tops_owns && busy)
  else $error("level fetch outside a tops step");

  a_done_go :
  assert property (@(posedge clk) disable iff (!rst_n) tops_done |-> go && busy)
  else $error("tops done without go");

  a_done_alone :
  assert property (@(posedge clk) disable iff (!rst_n) tops_done |-> !fetch_read)
  else $error("tops done in a cycle with a fetch");

  a_done_once :
  assert property (@(posedge clk) disable iff (!rst_n)
                   tops_done |=> !tops_done && (!busy || step_start))
  else $error("tops done held");

  a_clear_done :
  assert property (@(posedge clk) disable iff (!rst_n)
                   marks_clear == (tops_owns ? tops_done : step_start))
  else $error("marks cleared outside the end of an owned step or the start of another");

  // Tops leave in ascending instrument number and bid before ask
  logic             last_valid;
  logic [KEY_W-1:0] last_key;
  logic [KEY_W-1:0] emit_first;
  logic [KEY_W-1:0] emit_last;

  assign emit_first = {pair.first.instrument, pair.first.side};
  assign emit_last  = pair.two ? {pair.second.instrument, pair.second.side} : emit_first;

  always_ff @(posedge clk) begin
    if (!rst_n || tops_done) begin
      last_valid <= 1'b0;
    end else if (tops_emit) begin
      last_valid <= 1'b1;
      last_key   <= emit_last;
    end
  end

  a_step_order :
  assert property (@(posedge clk) disable iff (!rst_n)
                   tops_emit && last_valid |-> emit_first > last_key)
  else $error("implied tops of a step out of order");

  // ==========================================================================
  // State
  // ==========================================================================

  a_quiet :
  assert property (@(posedge clk) disable iff (!rst_n)
                   quiet |-> !dirty && !busy && !pending && settled)
  else $error("quiet with pending tops");

  // Nothing is marked once a settled unit is idle with dirty low
  a_dirty_marks :
  assert property (@(posedge clk) disable iff (!rst_n) settled && !dirty && !busy |-> !tops_fetch)
  else $error("fetch needed with nothing marked");

  int used_count;

  always_comb begin
    used_count = 0;
    for (int s = 0; s < SLOTS; s++) used_count += int'(slot_used[s]);
  end

  a_related :
  assert property (@(posedge clk) disable iff (!rst_n) $countones(related) == used_count)
  else $error("related flags and slots disagree");

  // Ranks are the order of the used slots by instrument number
  function automatic logic ranks_ordered();
    for (int a = 0; a < SLOTS; a++) begin
      if (slot_used[a] && (int'(rank[a]) >= used_count)) return 1'b0;
      for (int b = 0; b < SLOTS; b++) begin
        if (slot_used[a] && slot_used[b] &&
            ((slot_instrument[a] < slot_instrument[b]) != (rank[a] < rank[b]))) begin
          return 1'b0;
        end
      end
    end
    return 1'b1;
  endfunction

  a_ranks :
  assert property (@(posedge clk) disable iff (!rst_n) $rose(cfg_idle) |-> ranks_ordered())
  else $error("slot ranks out of instrument order");

  // ==========================================================================
  // Proof forms
  // ==========================================================================

  // The handshake and state rules again, each as one clocked expression
  // over the registered history above, the form that the proof flow reads
  f_start_idle :
  assert property (@(posedge clk) !rst_n || !step_start || !busy_q || done_q);

  f_start_settled :
  assert property (@(posedge clk) !rst_n || !step_start || !write_seen);

  f_start_flag :
  assert property (@(posedge clk) !rst_n || !tops_start || settled_q);

  f_start_no_fetch :
  assert property (@(posedge clk)
                   !rst_n || !step_start || (tops_owns && !quick_start) || !tops_fetch);

  f_quick_arm :
  assert property (@(posedge clk) !rst_n || !quick_arm || !pending || quick_start);

  f_quick_alone :
  assert property (@(posedge clk) !rst_n || !tops_start || (!pending && !quick_arm));

  f_owned :
  assert property (@(posedge clk) !rst_n || !busy || !busy_q || done_q || (tops_owns == owns_q));

  f_hold_free :
  assert property (@(posedge clk) !rst_n || !tops_owns || tops_start || !tops_hold);

  f_hold_step :
  assert property (@(posedge clk) !rst_n || !tops_hold || busy || pending);

  f_hold_first :
  assert property (@(posedge clk) !rst_n || !tops_done || !tops_hold || pending);

  f_no_book_write :
  assert property (@(posedge clk) !rst_n || !((busy && tops_owns) || tops_hold) || !book_write);

  f_emit_go :
  assert property (@(posedge clk) !rst_n || !tops_emit || (go && busy));

  f_fetch_owned :
  assert property (@(posedge clk) !rst_n || !fetch_read || (tops_owns && busy));

  f_done_go :
  assert property (@(posedge clk) !rst_n || !tops_done || (go && busy));

  f_done_alone :
  assert property (@(posedge clk) !rst_n || !tops_done || !fetch_read);

  f_hold_next :
  assert property (@(posedge clk) !rst_n || !tops_hold_next || tops_hold);

  f_read_unwritten :
  assert property (@(posedge clk) !rst_n || !source_read || step_start || !written);

  f_done_once :
  assert property (@(posedge clk) !rst_n || !done_q || (!tops_done && (!busy || step_start)));

  f_clear :
  assert property (@(posedge clk) !rst_n || (marks_clear == (tops_owns ? tops_done : step_start)));

  f_quiet :
  assert property (@(posedge clk) !rst_n || !quiet || (!dirty && !busy && !pending && settled));

endmodule
