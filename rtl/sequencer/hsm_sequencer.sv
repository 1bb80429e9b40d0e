// ============================================================================
// hsm_sequencer.sv : fair merge of the port heads into one sequence
// ============================================================================

module hsm_sequencer
  import hsm_pkg::*;
#(
    parameter int NUM_PORTS = hsm_pkg::NUM_PORTS
) (
    input logic                            clk,
    input logic                            rst_n,
    input logic                 [TS_W-1:0] tod,
          hsm_port_if.sequencer            ports[NUM_PORTS],
          hsm_seq_if.sequencer             out,
          hsm_mirror_if.sequencer          mirror,
          hsm_cfg_if.sequencer             cfg,
          hsm_stat_if.sequencer            stat
);

  localparam int KEY_W = TS_W + PORT_W;
  localparam int HALF = 32;
  localparam int SEQ_PIECE = 16;

  typedef struct packed {
    logic [TS_W-1:0]   ts;
    logic [PORT_W-1:0] rank;
  } seq_key_t;

  // Timestamp order as {less, equal}, from byte compares merged in a tree
  // to keep the 64-bit compare shallow
  function automatic logic [1:0] ts_order(logic [TS_W-1:0] a, logic [TS_W-1:0] b);
    logic [TS_W/8-1:0] less;
    logic [TS_W/8-1:0] equal;
    for (int i = 0; i < TS_W / 8; i++) begin
      less[i]  = a[8*i+:8] < b[8*i+:8];
      equal[i] = a[8*i+:8] == b[8*i+:8];
    end
    for (int width = 1; width < TS_W / 8; width *= 2) begin
      for (int i = 0; i < TS_W / 8; i += 2 * width) begin
        less[i]  = less[i+width] || (equal[i+width] && less[i]);
        equal[i] = equal[i+width] && equal[i];
      end
    end
    return {less[0], equal[0]};
  endfunction

  function automatic logic key_less(seq_key_t a, seq_key_t b);
    logic [1:0] order;
    order = ts_order(a.ts, b.ts);
    return order[1] || (order[0] && a.rank < b.rank);
  endfunction

  // ==========================================================================
  // Port interface
  // ==========================================================================

  logic        [NUM_PORTS-1:0] head_valid;
  port_entry_t                 head       [NUM_PORTS];
  seq_key_t                    head_key   [NUM_PORTS];
  seq_key_t                    mark_key   [NUM_PORTS];
  logic        [NUM_PORTS-1:0] active;
  logic        [NUM_PORTS-1:0] pop;
  seq_key_t                    frontier;

  for (genvar p = 0; p < NUM_PORTS; p++) begin : g_port
    assign head_valid[p]        = ports[p].head_valid;
    assign head[p]              = ports[p].head;
    assign active[p]            = ports[p].active;
    assign head_key[p].ts       = ports[p].head.key_ts;
    assign head_key[p].rank     = PORT_W'(p) - ports[p].head.key_ts[PORT_W-1:0];
    assign mark_key[p].ts       = ports[p].watermark;
    assign mark_key[p].rank     = PORT_W'(p) - ports[p].watermark[PORT_W-1:0];
    assign ports[p].pop         = pop[p];
    assign ports[p].frontier_ts = frontier.ts;
  end

  // ==========================================================================
  // Time limit, tod - hold_window over three stages
  // ==========================================================================

  logic [TS_W-1:0] tod_q;
  logic [HALF-1:0] tod_high_q;
  logic [HALF-1:0] tod_high_less_q;
  logic [HALF-1:0] limit_low_q;
  logic            limit_borrow_q;
  logic [TS_W-1:0] limit_q;
  logic            limit_valid_q;
  logic [  HALF:0] low_difference;

  // Decrements are written bit by bit, each bit turning over when all bits
  // below it are zero, because synthesis builds a plain decrement as a
  // borrow chain that misses the cycle
  function automatic logic [HALF-1:0] decrement(logic [HALF-1:0] value);
    logic [HALF-1:0] result;
    for (int i = 0; i < HALF; i++) begin
      result[i] = value[i] ^ !(|(value & ((HALF'(1) << i) - HALF'(1))));
    end
    return result;
  endfunction

  // Carry select on the window borrow, so the 13-bit subtract and the
  // decrement of the bits above it run side by side
  logic [       HOLD_W:0] window_difference;
  logic [HALF-HOLD_W-1:0] upper;
  logic [HALF-HOLD_W-1:0] upper_less;
  logic [       HALF-1:0] upper_decrement;
  logic                   unused_decrement;

  assign window_difference             = {1'b0, tod_q[HOLD_W-1:0]} - {1'b0, cfg.hold_window};
  assign upper                         = tod_q[HALF-1:HOLD_W];
  assign upper_decrement               = decrement(HALF'(upper));
  assign upper_less                    = upper_decrement[HALF-HOLD_W-1:0];
  assign unused_decrement              = ^upper_decrement[HALF-1:HALF-HOLD_W];
  assign low_difference[HOLD_W-1:0]    = window_difference[HOLD_W-1:0];
  assign low_difference[HALF-1:HOLD_W] = window_difference[HOLD_W] ? upper_less : upper;
  assign low_difference[HALF]          = window_difference[HOLD_W] && (upper == '0);

  logic            limit_valid_next;
  logic [TS_W-1:0] limit_next;

  // The decrement lags the upper half by a cycle, so a borrow is also
  // refused while the decrement still holds that of a zero upper half.
  assign limit_valid_next = !(limit_borrow_q && (tod_high_q == '0 || tod_high_less_q == '1));
  assign limit_next       = {limit_borrow_q ? tod_high_less_q : tod_high_q, limit_low_q};

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      limit_valid_q <= 1'b0;
    end else if (|active && (limit_valid_next != limit_valid_q)) begin
      limit_valid_q <= limit_valid_next;
    end
  end

  // A stale limit only delays releases, so it rests while no port is active.
  // The time of day is registered first, because it arrives late from the
  // engine input.
  // The decrement of the upper half follows that half a cycle later, which
  // at worst gives a lower limit for one cycle after the upper half steps.
  // The low half and the limit follow tod, which moves every cycle. The
  // upper half and the borrow load only when they change, so all of these
  // registers are reset. The borrow resets set, so the limit stays invalid
  // until the first sample of the time of day has reached it.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      tod_q           <= '0;
      tod_high_q      <= '0;
      tod_high_less_q <= '1;
      limit_low_q     <= '0;
      limit_borrow_q  <= 1'b1;
      limit_q         <= '0;
    end else begin
      if (|active) begin
        tod_q <= tod;
      end
      if (|active && (tod_q[TS_W-1:HALF] != tod_high_q)) begin
        tod_high_q <= tod_q[TS_W-1:HALF];
      end
      if (|active && (decrement(tod_high_q) != tod_high_less_q)) begin
        tod_high_less_q <= decrement(tod_high_q);
      end
      if (|active) begin
        limit_low_q <= low_difference[HALF-1:0];
      end
      if (|active && (low_difference[HALF] != limit_borrow_q)) begin
        limit_borrow_q <= low_difference[HALF];
      end
      if (|active) begin
        limit_q <= limit_next;
      end
    end
  end

  // ==========================================================================
  // Horizon minimum over empty active ports
  // ==========================================================================

  logic                 horizon_enable;
  logic                 horizon_valid;
  logic [    KEY_W-1:0] horizon_key;
  logic [NUM_PORTS-1:0] horizon_mask;
  logic [    KEY_W-1:0] leaf_key       [NUM_PORTS];
  logic [NUM_PORTS-1:0] head_q;

  for (genvar p = 0; p < NUM_PORTS; p++) begin : g_leaf
    assign leaf_key[p] = mark_key[p];
  end

  // A stale minimum is safe because watermarks never fall, so the tree
  // rests while no head is waiting.
  assign horizon_enable = |head_valid || |head_q;

  hsm_seq_horizon #(
      .NUM_PORTS(NUM_PORTS),
      .KEY_W    (KEY_W)
  ) u_horizon (
      .clk       (clk),
      .rst_n     (rst_n),
      .enable    (horizon_enable),
      .leaf_valid(active & ~head_valid),
      .leaf_key  (leaf_key),
      .min_valid (horizon_valid),
      .min_key   (horizon_key),
      .min_mask  (horizon_mask)
  );

  // ==========================================================================
  // Compare stage
  // ==========================================================================

  logic [NUM_PORTS-1:0] less_q       [NUM_PORTS];
  logic [NUM_PORTS-1:0] time_q;
  logic [NUM_PORTS-1:0] below_q;
  logic [NUM_PORTS-1:0] horizon_q;
  logic [NUM_PORTS-1:0] mask_q;
  logic [NUM_PORTS-1:0] active_q;
  logic                 popped_q;
  logic                 missing_q;
  logic [NUM_PORTS-1:0] head_next;
  logic [NUM_PORTS-1:0] mask_next;
  logic                 missing_next;

  assign head_next    = horizon_enable ? head_valid : head_q;
  assign mask_next    = horizon_enable ? horizon_mask : mask_q;
  assign missing_next = |(active & ~head_next & ~mask_next);

  // missing_q is the empty-port block of the release cycle, taken here from
  // the inputs of the flops it depends on to keep it off the pop path
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      head_q    <= '0;
      mask_q    <= '0;
      active_q  <= '0;
      missing_q <= 1'b0;
    end else begin
      if (horizon_enable && (head_valid != head_q)) begin
        head_q <= head_valid;
      end
      if (horizon_enable && (horizon_mask != mask_q)) begin
        mask_q <= horizon_mask;
      end
      if (active != active_q) begin
        active_q <= active;
      end
      if (missing_next != missing_q) begin
        missing_q <= missing_next;
      end
    end
  end

  // Each matrix bit holds unless both of its heads are valid, so synthesis
  // builds one enable a bit and leaves it without a gate. One gate on
  // |head_valid, open in reset, is placed here for all of them.
  logic compare_load;
  logic compare_clk;

  assign compare_load = |head_valid || !rst_n;

  hsm_clock_gate u_compare_gate (
      .clk      (clk),
      .enable   (compare_load),
      .gated_clk(compare_clk)
  );

  for (genvar p = 0; p < NUM_PORTS; p++) begin : g_row

    logic time_next;
    logic below_next;
    logic horizon_next;

    assign time_next    = limit_valid_q && |ts_order(head[p].key_ts, limit_q);
    assign below_next   = key_less(head_key[p], frontier);
    assign horizon_next = !horizon_valid || key_less(head_key[p], horizon_key);

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        time_q[p]    <= 1'b0;
        below_q[p]   <= 1'b0;
        horizon_q[p] <= 1'b0;
      end else if (|head_valid) begin
        time_q[p]    <= head_valid[p] ? time_next : time_q[p];
        below_q[p]   <= head_valid[p] ? below_next : below_q[p];
        horizon_q[p] <= head_valid[p] ? horizon_next : horizon_q[p];
      end
    end

    // Only the upper triangle is kept
    for (genvar q = 0; q < NUM_PORTS; q++) begin : g_column
      if (q > p) begin : g_less
        logic [       1:0] order;
        logic [PORT_W-1:0] low;
        logic              pair_less;

        // Equal timestamps share their low bits, so the rank order is a
        // fixed function of them for each pair
        assign order     = ts_order(head[p].key_ts, head[q].key_ts);
        assign low       = head[p].key_ts[PORT_W-1:0];
        assign pair_less = order[1] || (order[0] && (PORT_W'(p) - low) < (PORT_W'(q) - low));

        always_ff @(posedge compare_clk) begin
          if (!rst_n) begin
            less_q[p][q] <= 1'b0;
          end else if (|head_valid) begin
            less_q[p][q] <= (head_valid[p] && head_valid[q]) ? pair_less : less_q[p][q];
          end
        end
      end else begin : g_none
        assign less_q[p][q] = 1'b0;
      end
    end

  end

  // ==========================================================================
  // Winner and release
  // ==========================================================================

  logic        [NUM_PORTS-1:0] win;
  logic                        horizon_open;
  logic        [NUM_PORTS-1:0] eligible;
  logic                        go;
  logic                        release_now;
  logic                        out_free;
  logic        [   PORT_W-1:0] winner;
  logic                        late;
  port_entry_t                 chosen;
  seq_key_t                    chosen_key;

  for (genvar p = 0; p < NUM_PORTS; p++) begin : g_win
    logic [NUM_PORTS-1:0] beats;
    for (genvar q = 0; q < NUM_PORTS; q++) begin : g_beats
      if (q == p) begin : g_self
        assign beats[q] = 1'b1;
      end else if (q > p) begin : g_upper
        assign beats[q] = !head_q[q] || less_q[p][q];
      end else begin : g_lower
        assign beats[q] = !head_q[q] || !less_q[q][p];
      end
    end
    assign win[p] = head_q[p] && &beats;
  end

  // Horizon releases wait while an empty port is missing from the sampled
  // minimum, and in the cycle a port becomes active. Each row drives its own
  // pop, and the late inputs (active, ready) enter only at the last gates.
  // A message is popped only into an empty output register with both sinks
  // ready, because the mirror lowers the readies to hold releases back, and
  // a popped message must be offered until it is taken. A pop in the cycle
  // of a take would leave the mirror no way to refuse it.
  assign horizon_open = !missing_q && !(|(active & ~active_q));
  assign out_free     = !out.valid && out.journal_ready && out.router_ready;
  assign go           = rst_n && cfg.run && !mirror.standby && out_free && !popped_q;
  assign eligible     = win & (time_q | (horizon_q & {NUM_PORTS{horizon_open}}));
  assign pop          = eligible & {NUM_PORTS{go}};
  assign release_now  = |pop;

  always_comb begin
    winner     = '0;
    chosen     = '0;
    chosen_key = '0;
    late       = 1'b0;
    for (int p = 0; p < NUM_PORTS; p++) begin
      if (win[p]) begin
        winner     = winner | PORT_W'(p);
        chosen     = chosen | head[p];
        chosen_key = chosen_key | head_key[p];
        late       = late | below_q[p];
      end
    end
    late = late && !chosen.injected;
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      popped_q <= 1'b0;
    end else if (release_now || popped_q) begin
      popped_q <= release_now;
    end
  end

  // ==========================================================================
  // Frontier and sequence number
  // ==========================================================================

  logic [SEQ_W-1:0] seq;
  logic             seq_step;
  seq_key_t         replay_key;
  logic             replay_ahead;

  // A standby record takes a number and raises the frontier to its key as
  // a release would, but never lowers it
  assign replay_key.ts   = mirror.replay.key_ts;
  assign replay_key.rank = mirror.replay_port - mirror.replay.key_ts[PORT_W-1:0];
  assign replay_ahead    = key_less(frontier, replay_key);
  assign seq_step        = release_now || mirror.replay_valid;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      frontier <= '0;
    end else if (release_now && !(|(win & below_q))) begin
      frontier <= chosen_key;
    end else if (mirror.replay_valid && replay_ahead) begin
      frontier <= replay_key;
    end
  end

  // The number steps in 16-bit pieces, each on the all-ones of the pieces
  // below it, so no carry runs further than one piece in a cycle
  for (genvar k = 0; k < SEQ_W / SEQ_PIECE; k++) begin : g_seq_piece
    logic carry;

    if (k == 0) begin : g_first
      assign carry = 1'b1;
    end else begin : g_upper
      assign carry = &seq[SEQ_PIECE*k-1:0];
    end

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        seq[SEQ_PIECE*k+:SEQ_PIECE] <= '0;
      end else if (cfg.seq_base_load) begin
        seq[SEQ_PIECE*k+:SEQ_PIECE] <= cfg.seq_base[SEQ_PIECE*k+:SEQ_PIECE];
      end else if (seq_step && carry) begin
        seq[SEQ_PIECE*k+:SEQ_PIECE] <= seq[SEQ_PIECE*k+:SEQ_PIECE] + 1'b1;
      end
    end
  end

  // ==========================================================================
  // Output register
  // ==========================================================================

  logic            out_valid;
  seq_msg_t        out_data;
  logic [TS_W-1:0] out_key_ts;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      out_valid <= 1'b0;
    end else if (release_now || out.fire) begin
      out_valid <= release_now;
    end
  end

  seq_msg_t release_data;

  always_comb begin
    release_data.seq       = seq;
    release_data.port      = winner;
    release_data.injected  = chosen.injected;
    release_data.priv_firm = chosen.priv_firm;
    release_data.firm      = chosen.firm;
    release_data.msg       = chosen.msg;
    release_data.msg.late  = late;
  end

  always_ff @(posedge clk) begin
    if (release_now) begin
      out_data   <= release_data;
      out_key_ts <= chosen_key.ts;
    end
  end

  // Reset is synchronous, so the output is masked in the first reset cycle
  assign out.valid    = out_valid && rst_n;
  assign out.data     = out_data;
  assign out.key_ts   = out_key_ts;

  // ==========================================================================
  // Status and counters
  // ==========================================================================

  assign cfg.next_seq = seq;
  assign mirror.next_seq = seq;
  assign cfg.seq_idle = !out.valid && !(|head_valid);

  // Port of the last late release, so that the late port holds between
  // late strobes
  logic [PORT_W-1:0] late_port_q;

  always_ff @(posedge clk) begin
    if (release_now && late) begin
      late_port_q <= winner;
    end
  end

  // A release waits on a sink either in the output register or, since a
  // pop needs both readies, as a due winner in front of an empty register.
  // Both strobes are registered to keep the matrix off the counter paths.
  logic due;
  logic stall_journal_q;
  logic stall_router_q;

  assign due = rst_n && cfg.run && !mirror.standby && !out.valid && !popped_q && (|eligible);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      stall_journal_q <= 1'b0;
      stall_router_q  <= 1'b0;
    end else begin
      if (stall_journal_q != (!out.journal_ready && (out.valid || due))) begin
        stall_journal_q <= !out.journal_ready && (out.valid || due);
      end
      if (stall_router_q != (!out.router_ready && (out.valid || due))) begin
        stall_router_q <= !out.router_ready && (out.valid || due);
      end
    end
  end

  // Release strobes come from the output register, one cycle after the
  // release, so no path runs from the port handshakes to the counters
  assign stat.released      = popped_q;
  assign stat.late          = popped_q && out_data.msg.late;
  assign stat.late_port     = late_port_q;
  assign stat.stall_journal = stall_journal_q;
  assign stat.stall_router  = stall_router_q;

endmodule
