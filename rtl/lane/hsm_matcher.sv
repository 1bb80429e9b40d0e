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

  assign go = out_room && store.write_room && ladder.write_room;

  // ==========================================================================
  // Book changes seen by the implied unit
  // ==========================================================================

  // The implied unit reflects a change of the ladder port CAND_LATENCY
  // cycles after it, and a level read counts from its data cycle. The book
  // is settled for the tops step when no change came in that window. The
  // command engine asks only while it waits with the trailing stage done,
  // when no engine writes, so the writes of the current cycle are left out
  // and the late write requests stay off its state logic.
  localparam int WINDOW = CAND_LATENCY - 1;

  logic              book_settled;
  logic              book_change;
  logic              read_seen;
  logic [WINDOW-1:0] recent_change;
  logic [WINDOW-1:0] recent_change_n;

  assign book_change = ladder.write || ladder.best_write || read_seen || implied.phase_write;

  always_comb begin
    recent_change_n[0] = book_change;
    for (int i = 1; i < WINDOW; i++) begin
      recent_change_n[i] = recent_change[i-1];
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      read_seen     <= 1'b0;
      recent_change <= '0;
    end else begin
      if (read_seen != (ladder.read || (ladder.read_occupied && ladder.row_occupied))) begin
        read_seen <= ladder.read || (ladder.read_occupied && ladder.row_occupied);
      end
      if (recent_change != recent_change_n) begin
        recent_change <= recent_change_n;
      end
    end
  end

  assign book_settled = !read_seen && (recent_change == '0);

  // ==========================================================================
  // Trailing stage
  // ==========================================================================

  // Run in the first cycle of the next command
  logic   post_valid;
  trail_t post;
  trail_t post_n;
  trail_t post_out;
  logic   post_load;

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
  // Event hold
  // ==========================================================================

  // Each event waits in the hold register until the next one arrives or the
  // command ends, so the last event of a message can be marked.
  logic   end_now;
  logic   end_now_last;
  logic   end_pending;
  logic   end_last;
  logic   hold_valid;
  event_t hold_evt;
  logic   new_valid;
  event_t new_evt;

  assign new_valid = emit || sweep.emit || cancel.emit || uncross.emit ||
      (post_valid && post_out.emit);
  assign new_evt = emit ? emit_evt : sweep.emit ? sweep.evt : cancel.emit ? cancel.evt :
      uncross.emit ? uncross.evt : post_out.evt;
  assign end_now = finish || cancel.finish || (post_valid && post.end_cmd);
  assign end_now_last = (post_valid && post.end_cmd) ? post.last : cmd_last;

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
