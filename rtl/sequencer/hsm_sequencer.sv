// ============================================================================
// hsm_sequencer.sv : fair merge of the port heads into one sequence
// ============================================================================

module hsm_sequencer
  import hsm_pkg::*;
(
    input logic                            clk,
    input logic                            rst_n,
    input logic                 [TS_W-1:0] tod,
          hsm_port_if.sequencer            ports[NUM_PORTS],
          hsm_seq_if.sequencer             out,
          hsm_cfg_if.sequencer             cfg,
          hsm_stat_if.sequencer            stat
);

  localparam int KEY_W = TS_W + PORT_W;
  localparam int HALF = 32;

  typedef struct packed {
    logic [TS_W-1:0]   ts;
    logic [PORT_W-1:0] rank;
  } seq_key_t;

  function automatic logic key_less(seq_key_t a, seq_key_t b);
    logic high_less;
    logic high_equal;
    logic low_less;
    high_less  = a.ts[TS_W-1:HALF] < b.ts[TS_W-1:HALF];
    high_equal = a.ts[TS_W-1:HALF] == b.ts[TS_W-1:HALF];
    low_less   = {a.ts[HALF-1:0], a.rank} < {b.ts[HALF-1:0], b.rank};
    return high_less || (high_equal && low_less);
  endfunction

  function automatic logic ts_not_above(logic [TS_W-1:0] a, logic [TS_W-1:0] b);
    logic high_less;
    logic high_equal;
    logic low_not_above;
    high_less     = a[TS_W-1:HALF] < b[TS_W-1:HALF];
    high_equal    = a[TS_W-1:HALF] == b[TS_W-1:HALF];
    low_not_above = a[HALF-1:0] <= b[HALF-1:0];
    return high_less || (high_equal && low_not_above);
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
  // Time limit, tod - hold_window over two stages
  // ==========================================================================

  logic [HALF-1:0] tod_high_q;
  logic [HALF-1:0] limit_low_q;
  logic            limit_borrow_q;
  logic [TS_W-1:0] limit_q;
  logic            limit_valid_q;
  logic [  HALF:0] low_difference;

  assign low_difference = {1'b0, tod[HALF-1:0]} - {{(HALF + 1 - HOLD_W) {1'b0}}, cfg.hold_window};

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      limit_valid_q <= 1'b0;
    end else if (|active) begin
      limit_valid_q <= !(limit_borrow_q && tod_high_q == '0);
    end
  end

  // A stale limit only delays releases, so it rests while no port is active
  always_ff @(posedge clk) begin
    if (|active) begin
      tod_high_q     <= tod[TS_W-1:HALF];
      limit_low_q    <= low_difference[HALF-1:0];
      limit_borrow_q <= low_difference[HALF];
      limit_q        <= {tod_high_q - HALF'(limit_borrow_q), limit_low_q};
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
      .KEY_W(KEY_W)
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

  logic [NUM_PORTS-1:0] less_q    [NUM_PORTS];
  logic [NUM_PORTS-1:0] time_q;
  logic [NUM_PORTS-1:0] below_q;
  logic [NUM_PORTS-1:0] horizon_q;
  logic [NUM_PORTS-1:0] mask_q;
  logic [NUM_PORTS-1:0] active_q;
  logic                 popped_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      head_q   <= '0;
      mask_q   <= '0;
      active_q <= '0;
    end else begin
      if (horizon_enable) begin
        head_q <= head_valid;
        mask_q <= horizon_mask;
      end
      if (active != active_q) begin
        active_q <= active;
      end
    end
  end

  for (genvar p = 0; p < NUM_PORTS; p++) begin : g_row

    always_ff @(posedge clk) begin
      if (head_valid[p]) begin
        time_q[p]    <= limit_valid_q && ts_not_above(head[p].key_ts, limit_q);
        below_q[p]   <= key_less(head_key[p], frontier);
        horizon_q[p] <= !horizon_valid || key_less(head_key[p], horizon_key);
      end
    end

    // Only the upper triangle is kept
    for (genvar q = 0; q < NUM_PORTS; q++) begin : g_column
      if (q > p) begin : g_less
        always_ff @(posedge clk) begin
          if (head_valid[p] && head_valid[q]) begin
            less_q[p][q] <= key_less(head_key[p], head_key[q]);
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
  logic                        block;
  logic                        eligible;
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
  // minimum, and in the cycle a port becomes active.
  assign block       = |(active_q & ~head_q & ~mask_q) || |(active & ~active_q);
  assign eligible    = |(win & (time_q | (horizon_q &{NUM_PORTS{!block}})));
  assign out_free    = !out.valid || out.fire;
  assign release_now = rst_n && cfg.run && out_free && !popped_q && eligible;
  assign pop         = win & {NUM_PORTS{release_now}};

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

  logic [HALF-1:0] seq_low;
  logic [HALF-1:0] seq_high;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      frontier <= '0;
    end else if (release_now && !(|(win & below_q))) begin
      frontier <= chosen_key;
    end
  end

  // The high half steps on the low half's carry to keep one adder a stage
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      seq_low  <= '0;
      seq_high <= '0;
    end else if (cfg.seq_base_load) begin
      seq_low  <= cfg.seq_base[HALF-1:0];
      seq_high <= cfg.seq_base[SEQ_W-1:HALF];
    end else if (release_now) begin
      seq_low <= seq_low + 1'b1;
      if (&seq_low) begin
        seq_high <= seq_high + 1'b1;
      end
    end
  end

  // ==========================================================================
  // Output register
  // ==========================================================================

  logic     out_valid;
  seq_msg_t out_data;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      out_valid <= 1'b0;
    end else if (release_now || out.fire) begin
      out_valid <= release_now;
    end
  end

  seq_msg_t release_data;

  always_comb begin
    release_data.seq       = {seq_high, seq_low};
    release_data.port      = winner;
    release_data.injected  = chosen.injected;
    release_data.priv_firm = chosen.priv_firm;
    release_data.firm      = chosen.firm;
    release_data.msg       = chosen.msg;
    release_data.msg.late  = late;
  end

  always_ff @(posedge clk) begin
    if (release_now) begin
      out_data <= release_data;
    end
  end

  // Reset is synchronous, so the output is masked in the first reset cycle
  assign out.valid          = out_valid && rst_n;
  assign out.data           = out_data;

  // ==========================================================================
  // Status and counters
  // ==========================================================================

  assign cfg.next_seq       = {seq_high, seq_low};
  assign cfg.seq_idle       = !out.valid && !(|head_valid);

  assign stat.released      = release_now;
  assign stat.late          = release_now && late;
  assign stat.late_port     = winner;
  assign stat.stall_journal = out.valid && !out.journal_ready;
  assign stat.stall_router  = out.valid && !out.router_ready;

endmodule
