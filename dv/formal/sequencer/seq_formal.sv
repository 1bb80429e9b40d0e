// ============================================================================
// seq_formal.sv : four-port sequencer harness for the ordering proofs
// ============================================================================

// Lemmas are proved in their own runs and assumed in the others
`ifdef SEQ_PROVE_LIMIT
`define SEQ_LIMIT_FACT assert
`elsif SEQ_ASSUME_LEMMAS
`define SEQ_LIMIT_FACT assume
`endif

`ifdef SEQ_PROVE_TREE
`define SEQ_TREE_FACT assert
`elsif SEQ_ASSUME_LEMMAS
`define SEQ_TREE_FACT assume
`endif

`ifdef SEQ_PROVE_TIME
`define SEQ_TIME_FACT assert
`elsif SEQ_ASSUME_LEMMAS
`define SEQ_TIME_FACT assume
`endif

`ifdef SEQ_ASSUME_RULE
`define SEQ_RULE_FACT assume
`else
`define SEQ_RULE_FACT assert
`endif

// The ingress timing is both of its assumptions, and its runs take the
// time limit lemmas counted from the first active cycle
`ifdef SEQ_INGRESS
`define SEQ_TOD_HIGH
`define SEQ_HEAD_DELAY
`define SEQ_LIMIT_LEMMAS
`endif

module seq_formal
  import hsm_pkg::*;
#(
    parameter int PORTS = 4,
    parameter int BOUND_HORIZON = 5,
    parameter int BOUND_TIME = 5,
    parameter int BOUND_AGED = 5
) (
    input logic                                    clk,
    input logic                                    rst_n,
    input logic        [       TS_W-1:0]           tod,
    input logic        [     HOLD_W-1:0]           hold_window,
    input logic                                    run,
    input logic                                    journal_ready,
    input logic                                    router_ready,
    input logic                                    seq_base_load,
    input logic        [      SEQ_W-1:0]           seq_base,
    input logic        [      PORTS-1:0]           head_valid,
    input port_entry_t [      PORTS-1:0]           head,
    input logic        [      PORTS-1:0][TS_W-1:0] watermark,
    input logic        [      PORTS-1:0]           active,
    input logic        [CLIENT_ID_W-1:0]           watched_id
);

  localparam int KEY_W = TS_W + PORT_W;
  localparam int WAIT_W = 4;

  // ==========================================================================
  // Sequencer
  // ==========================================================================

  hsm_port_if ports[PORTS] ();
  hsm_seq_if out ();
  hsm_cfg_if cfg ();
  hsm_stat_if stat ();

  logic [PORTS-1:0] pop;
  logic [ TS_W-1:0] frontier_ts;

  for (genvar p = 0; p < PORTS; p++) begin : g_port
    assign ports[p].head_valid = head_valid[p];
    assign ports[p].head       = head[p];
    assign ports[p].watermark  = watermark[p];
    assign ports[p].active     = active[p];
    assign pop[p]              = ports[p].pop;
  end

  assign frontier_ts       = ports[0].frontier_ts;
  assign out.journal_ready = journal_ready;
  assign out.router_ready  = router_ready;
  assign cfg.run           = run;
  assign cfg.hold_window   = hold_window;
  assign cfg.seq_base      = seq_base;
  assign cfg.seq_base_load = seq_base_load;
  assign cfg.port_enable   = '0;

  // Mirror off
  hsm_mirror_if mirror_off ();
  assign mirror_off.standby      = 1'b0;
  assign mirror_off.replay_valid = 1'b0;
  assign mirror_off.replay_port  = '0;
  assign mirror_off.replay       = '0;

  hsm_sequencer #(
      .NUM_PORTS(PORTS)
  ) u_sequencer (
      .clk  (clk),
      .rst_n(rst_n),
      .tod  (tod),
      .ports(ports),
      .out  (out),
      .mirror(mirror_off),
      .cfg  (cfg),
      .stat (stat)
  );

  // ==========================================================================
  // Previous cycle
  // ==========================================================================

  logic                        started = 1'b0;
  logic                        live_q = 1'b0;
  logic                        live;
  logic [  TS_W-1:0]           tod_q;
  logic [HOLD_W-1:0]           hold_q;
  logic [ PORTS-1:0]           head_valid_q;
  logic [ PORTS-1:0][TS_W-1:0] key_ts_q;
  logic [ PORTS-1:0]           injected_q;
  logic [ PORTS-1:0]           pop_q;
  logic [ PORTS-1:0][TS_W-1:0] watermark_q;
  logic [ PORTS-1:0][TS_W-1:0] last_ts;
  logic [ PORTS-1:0]           active_q;
  logic [ PORTS-1:0][     3:0] active_history;
  logic                        out_valid_q;
  logic                        fire_q;

  assign live = started && rst_n;

  always_ff @(posedge clk) begin
    started      <= 1'b1;
    live_q       <= live;
    tod_q        <= tod;
    hold_q       <= hold_window;
    head_valid_q <= head_valid;
    for (int p = 0; p < PORTS; p++) begin
      key_ts_q[p]   <= head[p].key_ts;
      injected_q[p] <= head[p].injected;
    end
    pop_q       <= pop;
    watermark_q <= watermark;
    active_q    <= live ? active : '0;
    for (int p = 0; p < PORTS; p++) begin
      active_history[p] <= live ? {active_history[p][2:0], active[p]} : '0;
    end
    out_valid_q <= out.valid;
    fire_q      <= out.fire;
    for (int p = 0; p < PORTS; p++) begin
      if (head_valid[p]) begin
        last_ts[p] <= head[p].key_ts;
      end
    end
  end

  // ==========================================================================
  // Port FIFOs, time of day and configuration
  // ==========================================================================

  // A head stays until it is popped, keys never fall within a port, and the
  // watermark never passes a key the sequencer has not yet seen. A port that
  // joins has its watermark raised to the frontier first.
  always_comb begin
    if (!started) begin
      assume (!rst_n);
    end else begin
      assume (rst_n);
    end
    if (live_q) begin
      assume (tod >= tod_q);
`ifndef SEQ_HOLD_FREE
      assume (hold_window == hold_q);
`endif
      for (int p = 0; p < PORTS; p++) begin
        assume (watermark[p] >= watermark_q[p]);
        assume (!head_valid[p] || head[p].key_ts >= last_ts[p]);
        if (head_valid_q[p] && !pop_q[p]) begin
          assume (head_valid[p] && head[p].key_ts == key_ts_q[p]);
          assume (head[p].injected == injected_q[p]);
        end
        if (active[p] && !active_q[p]) begin
          assume (watermark[p] >= frontier_ts);
        end
      end
    end
`ifdef SEQ_TOD_HIGH
    assume (tod[TS_W-1:TS_W/2] != '0);
`endif
`ifdef SEQ_HEAD_DELAY
    for (int p = 0; p < PORTS; p++) begin
      assume (!head_valid[p] || active_history[p] == '1);
    end
`endif
    for (int p = 0; p < PORTS; p++) begin
      assume (!head_valid[p] || head[p].key_ts >= watermark[p]);
      assume (active[p] || !head_valid[p]);
    end
  end

  // ==========================================================================
  // Keys and release tests
  // ==========================================================================

  logic [KEY_W-1:0] key        [PORTS];
  logic [KEY_W-1:0] mark       [PORTS];
  logic [PORTS-1:0] seen;
  logic [PORTS-1:0] time_ok;
  logic [PORTS-1:0] horizon_ok;
  logic [PORTS-1:0] smallest;
  logic [PORTS-1:0] joined;

  // The rank is the specification's (port - timestamp) mod 16 at every size
  for (genvar p = 0; p < PORTS; p++) begin : g_key
    assign key[p] = {head[p].key_ts, PORT_W'(p) - head[p].key_ts[PORT_W-1:0]};
    assign mark[p] = {watermark[p], PORT_W'(p) - watermark[p][PORT_W-1:0]};
    assign time_ok[p] = {1'b0, tod} >= {1'b0, head[p].key_ts} + (TS_W + 1)'(hold_window);
  end

  assign seen   = live_q ? head_valid_q & ~pop_q : '0;
  assign joined = live_q ? active & ~active_q : '0;

  always_comb begin
    for (int p = 0; p < PORTS; p++) begin
      horizon_ok[p] = 1'b1;
      smallest[p]   = head_valid[p];
      for (int q = 0; q < PORTS; q++) begin
        if (q != p) begin
          if (active[q] && !(head_valid[q] ? key[p] < key[q] : key[p] < mark[q])) begin
            horizon_ok[p] = 1'b0;
          end
          if (head_valid[q] && !(key[p] < key[q])) begin
            smallest[p] = 1'b0;
          end
        end
      end
    end
  end

  // Popped head
  logic [KEY_W-1:0] popped_key;
  logic [ TS_W-1:0] popped_ts;
  logic             popped_time;
  logic             popped_rejoined;
  logic             popped_injected;

  always_comb begin
    popped_key = '0;
    popped_time = 1'b0;
    popped_injected = 1'b0;
    for (int p = 0; p < PORTS; p++) begin
      if (pop[p]) begin
        popped_key = key[p];
        popped_time = time_ok[p];
        popped_injected = head[p].injected;
      end
    end
    popped_ts = popped_key[KEY_W-1:PORT_W];
  end

  // ==========================================================================
  // Lemmas for the induction
  // ==========================================================================

  // Stored state that rests while idle, related to the present inputs
  localparam int STAGES = $clog2(PORTS);
  localparam int HALF = TS_W / 2;

  logic [KEY_W-1:0] last_key[PORTS];

  for (genvar p = 0; p < PORTS; p++) begin : g_last
    assign last_key[p] = {last_ts[p], PORT_W'(p) - last_ts[p][PORT_W-1:0]};
  end

  // Window of each time limit stage. A free window can change in any cycle,
  // and the stages load only while a port is active, so each stage is
  // compared with the window it was built from.
  logic [HOLD_W-1:0] hold_low;
  logic [HOLD_W-1:0] hold_limit;
  logic [HOLD_W-1:0] hold_flag;

`ifdef SEQ_HOLD_FREE
  always_ff @(posedge clk) begin
    if (live && |active) begin
      hold_low   <= hold_window;
      hold_limit <= hold_low;
    end
    hold_flag <= hold_limit;
  end
`else
  assign hold_low   = hold_window;
  assign hold_limit = hold_window;
  assign hold_flag  = hold_window;
`endif

  // Time limit stages below the time of day, with any port timing. The
  // borrow case is bounded through the decrement, so it also holds in the
  // reset state, where the borrow is set with a zero upper half.
  logic [TS_W:0] hold_low_wide;
  logic [TS_W:0] hold_limit_wide;
  logic [TS_W:0] tod_stage;
  logic [TS_W:0] borrow_limit;

  assign hold_low_wide   = (TS_W + 1)'(hold_low);
  assign hold_limit_wide = (TS_W + 1)'(hold_limit);
  assign tod_stage       = {1'b0, u_sequencer.tod_q};
  assign borrow_limit    = {1'b0, u_sequencer.tod_high_q - 1'b1, u_sequencer.limit_low_q};

  always_comb begin
    if (live) begin

`ifdef SEQ_TIME_FACT
      `SEQ_TIME_FACT(u_sequencer.tod_q <= tod);
      `SEQ_TIME_FACT(u_sequencer.tod_high_q <= u_sequencer.tod_q[TS_W-1:HALF]);
      `SEQ_TIME_FACT(
          u_sequencer.tod_high_less_q == '1
                     || u_sequencer.tod_high_less_q < u_sequencer.tod_high_q);
      if (!u_sequencer.limit_borrow_q) begin
        `SEQ_TIME_FACT(
            {1'b0, u_sequencer.tod_high_q, u_sequencer.limit_low_q} + hold_low_wide <= tod_stage);
      end else if (u_sequencer.tod_high_q != '0) begin
        `SEQ_TIME_FACT(borrow_limit + hold_low_wide <= tod_stage);
      end
      if (u_sequencer.limit_valid_q) begin
        `SEQ_TIME_FACT({1'b0, u_sequencer.limit_q} + hold_limit_wide <= tod_stage);
      end
      for (int p = 0; p < PORTS; p++) begin
        if (live_q && head_valid_q[p] && u_sequencer.time_q[p]) begin
          `SEQ_TIME_FACT({1'b0, key_ts_q[p]} + (TS_W + 1)'(hold_flag) <= {1'b0, tod_q});
        end
      end
`endif

`ifdef SEQ_TREE_FACT
      // Horizon tree against the present watermarks
      for (int n = 1; n < PORTS; n++) begin
        for (int q = 0; q < PORTS; q++) begin
          for (int stage = 1; stage <= STAGES; stage++) begin
            if (stage == STAGES - $clog2(
                    n + 1
                ) + 1 && ((q + PORTS) >> stage) == n &&
                    u_sequencer.u_horizon.stage_mask[stage][q]) begin
              `SEQ_TREE_FACT(u_sequencer.u_horizon.node_valid[n]);
              `SEQ_TREE_FACT(u_sequencer.u_horizon.node_key[n] <= mark[q]);
            end
          end
        end
      end
`endif

    end
  end

`ifdef SEQ_LIMIT_LEMMAS

  // Time limit stages counted from the first active cycle
  logic [     2:0] active_cycles;
  logic [  HALF:0] low_sum;
  logic [TS_W-1:0] low_source;
  logic [HALF-1:0] high_last;

  always_ff @(posedge clk) begin
    if (!live) begin
      active_cycles <= '0;
      high_last     <= '0;
    end else if (|active) begin
      if (active_cycles != 3'd4) begin
        active_cycles <= active_cycles + 1'b1;
      end
      high_last <= u_sequencer.tod_high_q;
    end
  end

  assign low_sum    = {1'b0, u_sequencer.limit_low_q} + (HALF + 1)'(hold_low);
  assign low_source = {u_sequencer.tod_high_q, low_sum[HALF-1:0]};

  always_comb begin
    if (live) begin

`ifdef SEQ_LIMIT_FACT
      // Active history
      `SEQ_LIMIT_FACT(active_cycles <= 3'd4);
      for (int p = 0; p < PORTS; p++) begin
        `SEQ_LIMIT_FACT(!active_history[p][0] || active_cycles >= 3'd1);
        `SEQ_LIMIT_FACT(active_history[p][1:0] != 2'b11 || active_cycles >= 3'd2);
        `SEQ_LIMIT_FACT(active_history[p][2:0] != 3'b111 || active_cycles >= 3'd3);
        `SEQ_LIMIT_FACT(active_history[p] != 4'b1111 || active_cycles == 3'd4);
      end

      // Time limit stages
      `SEQ_LIMIT_FACT(u_sequencer.tod_q <= tod);
      if (active_cycles == 3'd0) begin
        `SEQ_LIMIT_FACT(u_sequencer.tod_q == '0);
        `SEQ_LIMIT_FACT(u_sequencer.limit_low_q == '0);
        `SEQ_LIMIT_FACT(u_sequencer.limit_borrow_q);
        `SEQ_LIMIT_FACT(u_sequencer.limit_q == '0);
        `SEQ_LIMIT_FACT(!u_sequencer.limit_valid_q);
      end else begin
        `SEQ_LIMIT_FACT(u_sequencer.limit_borrow_q == low_sum[HALF]);
        `SEQ_LIMIT_FACT(low_source <= u_sequencer.tod_q);
      end
      if (active_cycles <= 3'd1) begin
        `SEQ_LIMIT_FACT(u_sequencer.tod_high_q == '0);
      end
      if (active_cycles <= 3'd2) begin
        `SEQ_LIMIT_FACT(u_sequencer.tod_high_less_q == '1);
      end
      if (active_cycles == 3'd4 && u_sequencer.limit_valid_q) begin
        `SEQ_LIMIT_FACT({1'b0, u_sequencer.limit_q} + hold_limit_wide <= {1'b0, u_sequencer.tod_q});
      end

`ifdef SEQ_TOD_HIGH
      if (active_cycles != 3'd0) begin
        `SEQ_LIMIT_FACT(u_sequencer.tod_q[TS_W-1:HALF] != '0);
      end
      if (active_cycles >= 3'd2) begin
        `SEQ_LIMIT_FACT(u_sequencer.tod_high_q != '0);
      end
      if (active_cycles >= 3'd3) begin
        `SEQ_LIMIT_FACT(u_sequencer.tod_high_less_q < u_sequencer.tod_high_q);
      end
`else
      // Over the whole range the decrement is that of the upper half one
      // active cycle before, which may still be zero
      `SEQ_LIMIT_FACT(high_last <= u_sequencer.tod_high_q);
      `SEQ_LIMIT_FACT(u_sequencer.tod_high_less_q == high_last - 1'b1);
`endif
`endif

    end
  end

`endif

`ifdef SEQ_ORDER

  // ==========================================================================
  // Release order
  // ==========================================================================

`ifdef SEQ_FLOOR

  // Largest key released by the horizon test alone, and the ports that have
  // joined since it was set
  logic [KEY_W-1:0] floor_key;
  logic             floor_valid;
  logic [PORTS-1:0] rejoined;

  always_ff @(posedge clk) begin
    if (!live) begin
      floor_valid <= 1'b0;
      rejoined    <= '0;
    end else begin
      if (|pop && !popped_time && (!floor_valid || popped_key > floor_key)) begin
        floor_key   <= popped_key;
        floor_valid <= 1'b1;
        rejoined    <= joined;
      end else begin
        rejoined <= rejoined | joined;
      end
    end
  end

  always_comb begin
    if (live) begin

      // Horizon floor
      if (floor_valid) begin
        assert (u_sequencer.frontier >= floor_key);
        for (int q = 0; q < PORTS; q++) begin
          assert (!(rejoined[q] || joined[q]) || !active[q]
                  || watermark[q] >= floor_key[KEY_W-1:PORT_W]);
          assert (rejoined[q] || joined[q] || !active[q] || mark[q] >= floor_key
                  || (live_q && last_key[q] >= floor_key));
        end
      end

    end
  end

  always_comb begin
    popped_rejoined = |(pop & rejoined);
    if (live && |pop && floor_valid) begin
      assert (popped_key >= floor_key || (popped_rejoined && popped_ts >= floor_key[KEY_W-1:PORT_W]));
    end
  end

`endif

  always_comb begin
    if (live) begin
      `SEQ_RULE_FACT((pop & (pop - 1'b1)) == '0);
      `SEQ_RULE_FACT((pop & ~head_valid) == '0);
      `SEQ_RULE_FACT(!(|pop) || run);
      for (int p = 0; p < PORTS; p++) begin
        if (pop[p]) begin
          for (int q = 0; q < PORTS; q++) begin
            if (q != p && seen[q]) begin
              `SEQ_RULE_FACT(key[p] < key[q]);
            end
          end
          `SEQ_RULE_FACT(time_ok[p] || horizon_ok[p]);
        end
      end
    end
  end

`endif

`ifdef SEQ_ONCE

  // ==========================================================================
  // Every popped head leaves exactly once
  // ==========================================================================

  // Each message is watched through its client ID, which the environment
  // gives to at most one head. Every other check here covers all messages.
  logic     [SEQ_W-1:0] count_seq;
  seq_msg_t             expect_data;
  logic                 watched_seen;
  logic                 watched_popped;
  logic                 watched_fired;
  logic     [PORTS-1:0] watched_head;
  logic                 arrival_watched;
  logic                 pop_watched;
  logic                 fire_watched;
  msg_t                 expect_msg;

  // The late flag is checked apart
  always_comb begin
    expect_msg      = expect_data.msg;
    expect_msg.late = out.data.msg.late;
  end

  always_comb begin
    for (int p = 0; p < PORTS; p++) begin
      watched_head[p] = head_valid[p] && head[p].msg.client_id == watched_id;
    end
  end

  assign arrival_watched = |(watched_head & ~seen);
  assign pop_watched     = |(watched_head & pop);
  assign fire_watched    = out.fire && out.data.msg.client_id == watched_id;

  always_ff @(posedge clk) begin
    if (!live) begin
      count_seq      <= '0;
      watched_seen   <= 1'b0;
      watched_popped <= 1'b0;
      watched_fired  <= 1'b0;
    end else begin
      if (seq_base_load) begin
        count_seq <= seq_base;
      end else if (|pop) begin
        count_seq <= count_seq + 1'b1;
      end
      watched_seen   <= watched_seen || arrival_watched;
      watched_popped <= watched_popped || pop_watched;
      watched_fired  <= watched_fired || fire_watched;
    end
  end

  always_ff @(posedge clk) begin
    for (int p = 0; p < PORTS; p++) begin
      if (pop[p]) begin
        expect_data.seq       <= count_seq;
        expect_data.port      <= PORT_W'(p);
        expect_data.injected  <= head[p].injected;
        expect_data.priv_firm <= head[p].priv_firm;
        expect_data.firm      <= head[p].firm;
        expect_data.msg       <= head[p].msg;
      end
    end
  end

  // Late flag against the largest key released before
  logic [KEY_W-1:0] frontier_key;
  logic             any_released;
  logic             expect_late;

  always_ff @(posedge clk) begin
    if (!live) begin
      any_released <= 1'b0;
      frontier_key <= '0;
    end else if (|pop) begin
      any_released <= 1'b1;
      if (!any_released || popped_key > frontier_key) begin
        frontier_key <= popped_key;
      end
    end
  end

  always_ff @(posedge clk) begin
    expect_late <= any_released && popped_key < frontier_key && !popped_injected;
  end

  always_comb begin
    if (live) begin
      if (any_released) begin
        assert (u_sequencer.frontier == frontier_key);
      end else begin
        assert (u_sequencer.frontier == '0);
      end
      if (live_q && |pop_q) begin
        assert (out.data.msg.late == expect_late);
      end
    end
  end

  // Whole heads and the watched ID are held here only
  port_entry_t [PORTS-1:0] head_q;
  logic [CLIENT_ID_W-1:0] watched_q;

  always_ff @(posedge clk) begin
    head_q    <= head;
    watched_q <= watched_id;
  end

  always_comb begin
    if (live_q) begin
      assume (watched_id == watched_q);
      for (int p = 0; p < PORTS; p++) begin
        if (head_valid_q[p] && !pop_q[p]) begin
          assume (head[p] == head_q[p]);
        end
      end
    end
  end

  // The watched message arrives once
  always_comb begin
    if (live && watched_seen) begin
      assume (!arrival_watched);
    end
    if (live) begin
      assume (((watched_head & ~seen) & ((watched_head & ~seen) - 1'b1)) == '0);
    end
  end

  always_comb begin
    if (live) begin
      assert ((pop & (pop - 1'b1)) == '0);
      assert ((pop & ~head_valid) == '0);
      assert (!(|pop) || !out.valid || out.fire);
    end
    if (live && live_q) begin
      assert (out.valid == (|pop_q || (out_valid_q && !fire_q)));
      if (out.valid) begin
        assert (out.data.seq == expect_data.seq);
        assert (out.data.port == expect_data.port);
        assert (out.data.injected == expect_data.injected);
        assert (out.data.priv_firm == expect_data.priv_firm);
        assert (out.data.firm == expect_data.firm);
        assert (out.data.msg == expect_msg);
      end
    end
    if (live) begin
      assert (count_seq == u_sequencer.seq);
      assert ((watched_head & (watched_head - 1'b1)) == '0);
      assert (!watched_popped || watched_seen);
      assert (!watched_popped || watched_head == '0);
      assert (!(|(watched_head & seen)) || watched_seen);
      assert (!watched_fired || watched_popped);
      assert (!watched_fired || !out.valid || out.data.msg.client_id != watched_id);
      if (pop_watched) begin
        assert (!watched_popped);
      end
      if (fire_watched) begin
        assert (!watched_fired && watched_popped);
      end
      if (watched_popped && !watched_fired) begin
        assert (out.valid && out.data.msg.client_id == watched_id);
      end
      if (!watched_popped && out.valid) begin
        assert (out.data.msg.client_id != watched_id);
      end
    end
  end

`endif

`ifdef SEQ_BOUND

  // ==========================================================================
  // Release within a bound of the release tests
  // ==========================================================================

  // A head is due when it is the smallest head and passes a test. Each wait
  // counts the cycles it stays due and unreleased with the engine running,
  // both sinks ready and no port joining, and restarts otherwise. A change
  // of the hold window restarts the waits that the time test can end,
  // because the limit takes a new window only three stages later. A head
  // older than the largest window is due by time under every window.
  localparam int BOUND_ANY = BOUND_TIME > BOUND_HORIZON ? BOUND_TIME : BOUND_HORIZON;
  localparam logic [TS_W:0] HOLD_TOP = (TS_W + 1)'((1 << HOLD_W) - 1);

  logic [ PORTS-1:0] aged;
  logic [ PORTS-1:0] due;
  logic [ PORTS-1:0] due_time;
  logic [ PORTS-1:0] due_horizon;
  logic [ PORTS-1:0] due_aged;
  logic [ PORTS-1:0] due_q;
  logic [ PORTS-1:0] due_horizon_q;
  logic [ PORTS-1:0] due_aged_q;
  logic              steady;
  logic              window_kept;
  logic [WAIT_W-1:0] wait_any;
  logic [WAIT_W-1:0] wait_time;
  logic [WAIT_W-1:0] wait_horizon;
  logic [WAIT_W-1:0] wait_aged;

  for (genvar p = 0; p < PORTS; p++) begin : g_aged
    assign aged[p] = {1'b0, tod} >= {1'b0, head[p].key_ts} + HOLD_TOP;
  end

  assign due         = smallest & (time_ok | horizon_ok);
  assign due_time    = smallest & time_ok;
  assign due_horizon = smallest & horizon_ok;
  assign due_aged    = smallest & aged;
  assign steady      = run && journal_ready && router_ready && joined == '0;
  assign window_kept = live_q && hold_window == hold_q;

  always_ff @(posedge clk) begin
    if (!live) begin
      due_q         <= '0;
      due_horizon_q <= '0;
      due_aged_q    <= '0;
      wait_any      <= '0;
      wait_time     <= '0;
      wait_horizon  <= '0;
      wait_aged     <= '0;
    end else begin
      due_q         <= due;
      due_horizon_q <= due_horizon;
      due_aged_q    <= due_aged;
      if (|due && steady && !(|pop)) begin
        wait_any <= (due == due_q && window_kept) ? wait_any + 1'b1 : WAIT_W'(1);
      end else begin
        wait_any <= '0;
      end
      if (|due_time && steady && !(|pop)) begin
        wait_time <= (due_time == due_q && window_kept) ? wait_time + 1'b1 : WAIT_W'(1);
      end else begin
        wait_time <= '0;
      end
      if (|due_horizon && steady && !(|pop)) begin
        wait_horizon <= (due_horizon == due_horizon_q) ? wait_horizon + 1'b1 : WAIT_W'(1);
      end else begin
        wait_horizon <= '0;
      end
      if (|due_aged && steady && !(|pop)) begin
        wait_aged <= (due_aged == due_aged_q) ? wait_aged + 1'b1 : WAIT_W'(1);
      end else begin
        wait_aged <= '0;
      end
    end
  end

  // The time of day moves by less than 2^24 ns a cycle, so its upper half
  // steps at most once in the bound. A jump of 2^32 ns or more in every
  // cycle would keep the limit one upper-half step behind.
  always_comb begin
    if (live_q) begin
      assume (tod - tod_q < TS_W'(1) << 24);
    end
  end

  always_comb begin
    if (live) begin
      assert (wait_any <= WAIT_W'(BOUND_ANY));
      assert (wait_time <= WAIT_W'(BOUND_TIME));
      assert (wait_horizon <= WAIT_W'(BOUND_HORIZON));
      assert (wait_aged <= WAIT_W'(BOUND_AGED));
    end
  end

`endif

endmodule
