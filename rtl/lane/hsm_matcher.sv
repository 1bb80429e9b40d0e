// ============================================================================
// hsm_matcher.sv : lane command engine and price-time matching
// ============================================================================

module hsm_matcher
  import hsm_pkg::*;
  import hsm_lane_pkg::*;
#(
    parameter int LANE       = 0,
    parameter int LANE_SLOTS = 4096
) (
    input  logic                                      clk,
    input  logic                                      rst_n,
    input  logic                                      in_valid,
    output logic                                      in_ready,
    input  lane_cmd_t                                 in_cmd,
    output logic                                      out_push,
    output event_t                                    out_evt,
    input  logic                                      out_room,
           hsm_store_if.matcher                       store,
           hsm_ladder_if.matcher                      ladder,
           hsm_implied_if.matcher                     implied,
           hsm_implied_if.sweep                       implied_cand,
    output logic                                      quiet,
    output logic                                      forward_best,
    output logic                  [LOCAL_INSTR_W-1:0] forward_instr,
    output logic                                      forward_side,
    output best_t                                     forward_value
);

  // ==========================================================================
  // Engine ports
  // ==========================================================================

  logic   cmd_last;
  logic   go;
  logic   queue_room;
  logic   emit;
  event_t emit_evt;
  logic   finish;
  logic   sweep_owns;
  logic   cancel_owns;
  logic   uncross_owns;

  hsm_sweep_if sweep ();
  hsm_cancel_if cancel ();
  hsm_uncross_if uncross ();

  hsm_store_if own_store ();
  hsm_ladder_if own_ladder ();
  hsm_store_if sweep_store ();
  hsm_ladder_if sweep_ladder ();
  hsm_store_if cancel_store ();
  hsm_ladder_if cancel_ladder ();
  hsm_store_if uncross_store ();
  hsm_ladder_if uncross_ladder ();

  assign go = out_room && store.write_room && ladder.write_room && queue_room;

  // The implied unit tells when it has seen every book change. The command
  // engine asks only while it waits with the trailing stage done, when no
  // engine writes.
  logic book_settled;

  assign book_settled = implied.settled;

  // ==========================================================================
  // Trailing stage
  // ==========================================================================

  // Run in the first cycle of the next command
  logic   post_valid;
  trail_t post;
  trail_t post_n;
  trail_t post_out;
  logic   post_load;
  logic   post_step;
  logic   post_step_n;

  always_comb begin
    post_out               = post;
    post_out.level.visible = post.level.visible + post.visible_delta;
    post_out.level.hidden  = post.level.hidden + post.hidden_delta;
    post_out.evt.price     = post.evt.price + PRICE_W'(post.level_index);
    if (post.sum_event) begin
      post_out.evt.quantity = post.level.visible + post.visible_delta;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      post_valid <= 1'b0;
    end else if (post_valid != post_load) begin
      post_valid <= post_load;
    end
  end

  // A quick step follows the trailing stage in the event order
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      post_step <= 1'b0;
    end else if (post_load && (post_step != post_step_n)) begin
      post_step <= post_step_n;
    end
  end

  // The best-price fields load only with a best write, so that the forward
  // bus to the ladder holds between writes
  always_ff @(posedge clk) begin
    if (post_load) begin
      post.rec_write     <= post_n.rec_write;
      post.rec_slot      <= post_n.rec_slot;
      post.rec_mask      <= post_n.rec_mask;
      post.rec           <= post_n.rec;
      post.level_write   <= post_n.level_write;
      post.level_instr   <= post_n.level_instr;
      post.level_side    <= post_n.level_side;
      post.level_index   <= post_n.level_index;
      post.level         <= post_n.level;
      post.visible_delta <= post_n.visible_delta;
      post.hidden_delta  <= post_n.hidden_delta;
      post.sum_event     <= post_n.sum_event;
      post.best_write    <= post_n.best_write;
      post.emit          <= post_n.emit;
      post.evt           <= post_n.evt;
      post.end_cmd       <= post_n.end_cmd;
      post.last          <= post_n.last;
    end
    if (post_load && post_n.best_write) begin
      post.best_instr <= post_n.best_instr;
      post.best_side  <= post_n.best_side;
      post.best       <= post_n.best;
    end
  end

  // Best-price write for the lookup forward
  assign forward_best  = post_valid && post.best_write;
  assign forward_instr = post.best_instr;
  assign forward_side  = post.best_side;
  assign forward_value = post.best;

  // ==========================================================================
  // Event queue
  // ==========================================================================

  // A message whose tops step runs beside the next command closes with a
  // step mark on its last entry. Once that entry leaves, the step has the
  // hold to itself until its end closes the message, and the entries of the
  // commands after it wait in the queue. Two marks are out at most: a step
  // that reads or emits and the quick step armed behind it.
  localparam int QUEUE_DEPTH = 8;
  localparam int QUEUE_RESERVE = 5;
  localparam int QUEUE_W = $clog2(QUEUE_DEPTH);
  localparam int QUEUE_COUNT_W = QUEUE_W + 1;

  typedef struct packed {
    logic   evt_valid;
    event_t evt;
    logic   end_cmd;
    logic   end_last;
    logic   step_after;
  } queued_t;

  logic                        tops_defer;
  logic                        step_mark;
  logic                        turn;
  logic                        turn_set;
  logic    [QUEUE_COUNT_W-1:0] marks_queued;
  queued_t                     queue_out;
  logic                        queue_valid;
  logic                        queue_ready;
  logic    [QUEUE_COUNT_W-1:0] queue_count;
  logic    [QUEUE_COUNT_W-1:0] queue_count_n;
  logic                        queue_push;
  logic                        queue_pop;
  logic                        direct;
  queued_t                     item;
  logic                        item_valid;

  logic                        end_now;
  logic                        end_now_last;
  logic                        new_valid;
  event_t                      new_evt;

  assign item.evt_valid = emit || sweep.emit || cancel.emit || uncross.emit ||
      (post_valid && post_out.emit);
  assign item.evt = emit ? emit_evt : sweep.emit ? sweep.evt : cancel.emit ? cancel.evt :
      uncross.emit ? uncross.evt : post_out.evt;
  assign item.end_cmd = (finish && !tops_defer && !step_mark) || cancel.finish ||
      (post_valid && post.end_cmd);
  assign item.end_last = (post_valid && post.end_cmd) ? post.last : cmd_last;
  assign item.step_after = tops_defer || step_mark || (post_valid && post_step);
  assign item_valid = item.evt_valid || item.end_cmd || item.step_after;

  assign queue_push = item_valid && ((queue_count != '0) || turn);
  assign queue_ready = !turn && out_room;
  assign queue_pop = queue_valid && queue_ready;
  assign direct = item_valid && (queue_count == '0) && !turn;

  /* verilator lint_off PINCONNECTEMPTY */
  hsm_fifo_flop #(
      .WIDTH  ($bits(queued_t)),
      .DEPTH  (QUEUE_DEPTH),
      .COUNT_W(QUEUE_COUNT_W)
  ) u_queue (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (queue_push),
      .in_ready (),
      .in_data  (item),
      .out_valid(queue_valid),
      .out_ready(queue_ready),
      .out_data (queue_out),
      .count    (queue_count)
  );
  /* verilator lint_on PINCONNECTEMPTY */

  assign queue_count_n = queue_count + QUEUE_COUNT_W'(queue_push) - QUEUE_COUNT_W'(queue_pop);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      queue_room <= 1'b1;
    end else begin
      if (queue_room != (queue_count_n <= QUEUE_COUNT_W'(QUEUE_DEPTH - QUEUE_RESERVE))) begin
        queue_room <= queue_count_n <= QUEUE_COUNT_W'(QUEUE_DEPTH - QUEUE_RESERVE);
      end
    end
  end

  // Step turn, from the cycle after its mark left to the end of the step
  assign turn_set = (queue_pop && queue_out.step_after) || (direct && item.step_after);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      turn         <= 1'b0;
      marks_queued <= '0;
    end else begin
      if (turn_set || (turn && implied.tops_done)) begin
        turn <= turn_set;
      end
      if ((queue_push && item.step_after) != (queue_pop && queue_out.step_after)) begin
        marks_queued <= (queue_push && item.step_after) ? marks_queued + QUEUE_COUNT_W'(1) :
            marks_queued - QUEUE_COUNT_W'(1);
      end
    end
  end

  assign implied.go        = implied.tops_owns ? go : (turn && out_room);
  assign implied.tops_owed = (queue_count != '0) || turn;

  // What reaches the hold: the step in its turn, else the queue head, else
  // the engines when nothing is queued
  always_comb begin
    if (turn) begin
      new_valid    = implied.tops_emit;
      new_evt      = implied.tops_evt;
      end_now      = implied.tops_done;
      end_now_last = 1'b1;
    end else if (queue_valid) begin
      new_valid    = queue_pop && queue_out.evt_valid;
      new_evt      = queue_out.evt;
      end_now      = queue_pop && queue_out.end_cmd;
      end_now_last = queue_out.end_last;
    end else begin
      new_valid    = item.evt_valid && !turn;
      new_evt      = item.evt;
      end_now      = item.end_cmd && !turn;
      end_now_last = item.end_last;
    end
  end

  // ==========================================================================
  // Event hold
  // ==========================================================================

  // Each event waits in the hold register until the next one arrives or the
  // command ends, so the last event of a message can be marked.
  logic   end_pending;
  logic   end_last;
  logic   hold_valid;
  event_t hold_evt;

  always_comb begin
    out_push = 1'b0;
    out_evt  = hold_evt;
    if (end_pending && end_last) begin
      out_push = 1'b1;
      if (hold_valid) begin
        out_evt.last = 1'b1;
      end else begin
        out_evt      = '0;
        out_evt.kind = EVT_NONE;
        out_evt.last = 1'b1;
      end
    end else if (new_valid && hold_valid) begin
      out_push     = 1'b1;
      out_evt.last = 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      hold_valid  <= 1'b0;
      end_pending <= 1'b0;
      end_last    <= 1'b0;
    end else begin
      if (new_valid || (end_pending && end_last)) begin
        hold_valid <= new_valid;
      end
      if (end_pending != end_now) begin
        end_pending <= end_now;
      end
      if (end_now) begin
        end_last <= end_now_last;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (new_valid) begin
      hold_evt <= new_evt;
    end
  end

  // ==========================================================================
  // Command state machine
  // ==========================================================================

  hsm_matcher_command #(
      .LANE(LANE)
  ) u_command (
      .clk         (clk),
      .rst_n       (rst_n),
      .in_valid    (in_valid),
      .in_ready    (in_ready),
      .in_cmd      (in_cmd),
      .go          (go),
      .post_valid  (post_valid),
      .book_settled(book_settled),
      .tops_behind ((turn && !implied.tops_done) || (marks_queued != '0)),
      .tops_defer  (tops_defer),
      .step_mark   (step_mark),
      .post_step_n (post_step_n),
      .cmd_last    (cmd_last),
      .emit        (emit),
      .emit_evt    (emit_evt),
      .finish      (finish),
      .post_load   (post_load),
      .post_n      (post_n),
      .sweep_owns  (sweep_owns),
      .cancel_owns (cancel_owns),
      .uncross_owns(uncross_owns),
      .quiet       (quiet),
      .own_store   (own_store),
      .own_ladder  (own_ladder),
      .sweep       (sweep),
      .cancel      (cancel),
      .uncross     (uncross),
      .implied     (implied)
  );

  // ==========================================================================
  // Engines and book mux
  // ==========================================================================

  hsm_lane_book_mux u_book_mux (
      .sweep_owns     (sweep_owns),
      .cancel_owns    (cancel_owns),
      .uncross_owns   (uncross_owns),
      .level_head_read(sweep.head_read || uncross.head_read),
      .post_valid     (post_valid),
      .post           (post_out),
      .main_store     (store),
      .main_ladder    (ladder),
      .own_store      (own_store),
      .own_ladder     (own_ladder),
      .sweep_store    (sweep_store),
      .sweep_ladder   (sweep_ladder),
      .cancel_store   (cancel_store),
      .cancel_ladder  (cancel_ladder),
      .uncross_store  (uncross_store),
      .uncross_ladder (uncross_ladder)
  );

  hsm_sweep #(
      .LANE(LANE)
  ) u_sweep (
      .clk    (clk),
      .rst_n  (rst_n),
      .go     (go),
      .sweep  (sweep),
      .store  (sweep_store),
      .ladder (sweep_ladder),
      .implied(implied_cand)
  );

  hsm_cancel #(
      .LANE      (LANE),
      .LANE_SLOTS(LANE_SLOTS)
  ) u_cancel (
      .clk   (clk),
      .rst_n (rst_n),
      .port  (cancel),
      .store (cancel_store),
      .ladder(cancel_ladder)
  );

  hsm_uncross #(
      .LANE(LANE)
  ) u_uncross (
      .clk   (clk),
      .rst_n (rst_n),
      .port  (uncross),
      .store (uncross_store),
      .ladder(uncross_ladder)
  );

endmodule
