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
    input logic                        tops_owns,
    input logic                        tops_done,
    input logic                        tops_emit,
    input event_t                      tops_evt,
    input logic                        fetch_read,
    input logic                        fetch_look,
    input logic   [ LOCAL_INSTR_W-1:0] fetch_instr,
    input logic   [ LOCAL_INSTR_W-1:0] best_instr,
    input logic                        marks_clear,
    input logic                        busy,
    input logic                        book_write,
    input logic                        dirty,
    input logic                        quiet,
    input logic   [MAX_LANE_INSTR-1:0] related,
    input logic                        slot_used      [SLOTS],
    input logic   [       INSTR_W-1:0] slot_instrument[SLOTS],
    input logic   [  SLOT_INDEX_W-1:0] rank           [SLOTS]
);

  localparam int KEY_W = INSTR_W + 1;

  implied_pair_t pair;

  assign pair = event_implied_pair(tops_evt);

  // ==========================================================================
  // Engine side
  // ==========================================================================

  a_cfg_spacing :
  assert property (@(posedge clk) disable iff (!rst_n) cfg_relation |=> !cfg_relation [* 7])
  else $error("relation writes closer than 8 cycles");

  a_cfg_idle :
  assert property (@(posedge clk) disable iff (!rst_n) cfg_relation |-> cfg_idle && !busy)
  else $error("relation write while the unit is busy");

  // The step is busy from its tops_start cycle
  a_start_idle :
  assert property (@(posedge clk) disable iff (!rst_n) tops_start |-> tops_owns && !$past(busy))
  else $error("tops step started while one runs or without the book");

  // The unit must have seen every write before the step starts
  logic [1:0] recent_write;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      recent_write <= '0;
    end else begin
      recent_write <= {recent_write[0], book_write};
    end
  end

  a_start_settled :
  assert property (@(posedge clk) disable iff (!rst_n) tops_start |-> recent_write == '0)
  else $error("tops step started over a book write the unit has not seen");

  a_owned :
  assert property (@(posedge clk) disable iff (!rst_n) busy |-> tops_owns)
  else $error("book taken from a running tops step");

  a_no_book_write :
  assert property (@(posedge clk) disable iff (!rst_n) busy |-> !book_write)
  else $error("book written during a tops step");

  a_lookup :
  assert property (@(posedge clk) disable iff (!rst_n) fetch_look |-> best_instr == fetch_instr)
  else $error("best lookup not driven by the fetch");

  // ==========================================================================
  // Tops step
  // ==========================================================================

  a_emit_go :
  assert property (@(posedge clk) disable iff (!rst_n) tops_emit |-> go && tops_owns && busy)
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

  a_done_alone :
  assert property (@(posedge clk) disable iff (!rst_n) tops_done |-> !tops_emit && !fetch_read)
  else $error("tops done in a cycle with a request");

  a_done_once :
  assert property (@(posedge clk) disable iff (!rst_n) tops_done |=> !tops_done && !busy)
  else $error("tops done held");

  a_clear_done :
  assert property (@(posedge clk) disable iff (!rst_n) marks_clear == tops_done)
  else $error("marks cleared outside the end of a tops step");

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
  assert property (@(posedge clk) disable iff (!rst_n) quiet |-> !dirty && !busy)
  else $error("quiet with pending tops");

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

endmodule
