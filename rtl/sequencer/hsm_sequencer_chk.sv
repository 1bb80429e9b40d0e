// ============================================================================
// hsm_sequencer_chk.sv : release order and output handshake assertions
// ============================================================================

module hsm_sequencer_chk
  import hsm_pkg::*;
#(
    parameter int NUM_PORTS = hsm_pkg::NUM_PORTS,
    parameter int BOUND_HORIZON = 5,
    parameter int BOUND_TIME = 5,
    parameter int BOUND_AGED = 5
) (
    input logic                          clk,
    input logic                          rst_n,
    input logic                          run,
    input logic                          seq_base_load,
    input logic        [      SEQ_W-1:0] seq_base,
    input logic        [       TS_W-1:0] tod,
    input logic        [     HOLD_W-1:0] hold_window,
    input logic        [  NUM_PORTS-1:0] head_valid,
    input port_entry_t                   head         [NUM_PORTS],
    input logic        [TS_W+PORT_W-1:0] mark         [NUM_PORTS],
    input logic        [  NUM_PORTS-1:0] active,
    input logic        [  NUM_PORTS-1:0] pop,
    input logic                          out_valid,
    input seq_msg_t                      out_data,
    input logic                          journal_ready,
    input logic                          router_ready,
    input logic                          fire,
    input logic        [       TS_W-1:0] tod_stage,
    input logic        [     TS_W/2-1:0] tod_high,
    input logic        [     TS_W/2-1:0] tod_high_less,
    input logic        [     TS_W/2-1:0] limit_low,
    input logic                          limit_borrow,
    input logic        [       TS_W-1:0] limit,
    input logic                          limit_valid,
    input logic        [  NUM_PORTS-1:0] time_flag,
    input logic                          standby,
    input logic                          replay_valid,
    input logic        [     PORT_W-1:0] replay_port,
    input logic        [       TS_W-1:0] replay_ts
);

  localparam int KEY_W = TS_W + PORT_W;
  localparam int WAIT_W = 4;
  localparam logic [TS_W-1:0] TOD_STEP_LIMIT = TS_W'(1) << 24;
  localparam logic [TS_W:0] HOLD_TOP = (TS_W + 1)'((1 << HOLD_W) - 1);
  localparam int BOUND_ANY = BOUND_TIME > BOUND_HORIZON ? BOUND_TIME : BOUND_HORIZON;

  // ==========================================================================
  // Released key, frontier and sequence, kept here
  // ==========================================================================

  logic [    KEY_W-1:0] key             [NUM_PORTS];
  logic [    KEY_W-1:0] popped_key;
  logic                 popped_injected;
  logic [   PORT_W-1:0] popped_port;
  logic [    KEY_W-1:0] max_key;
  logic                 any_released;
  logic                 expect_late;
  logic [    SEQ_W-1:0] expect_seq;
  logic [    SEQ_W-1:0] count_seq;
  logic [NUM_PORTS-1:0] head_seen;
  logic [    KEY_W-1:0] replay_key;

  assign replay_key = {replay_ts, replay_port - replay_ts[PORT_W-1:0]};

  for (genvar p = 0; p < NUM_PORTS; p++) begin : g_key
    assign key[p] = {head[p].key_ts, PORT_W'(p) - head[p].key_ts[PORT_W-1:0]};
  end

  always_comb begin
    popped_key      = '0;
    popped_injected = 1'b0;
    popped_port     = '0;
    for (int p = 0; p < NUM_PORTS; p++) begin
      if (pop[p]) begin
        popped_key      = key[p];
        popped_injected = head[p].injected;
        popped_port     = PORT_W'(p);
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      max_key      <= '0;
      any_released <= 1'b0;
      count_seq    <= '0;
      head_seen    <= '0;
    end else begin
      head_seen <= head_valid & ~pop;
      if (seq_base_load) begin
        count_seq <= seq_base;
      end else if (|pop || replay_valid) begin
        count_seq <= count_seq + 1'b1;
      end
      if (|pop) begin
        any_released <= 1'b1;
        if (!any_released || popped_key > max_key) begin
          max_key <= popped_key;
        end
      end else if (replay_valid) begin
        any_released <= 1'b1;
        if (!any_released || replay_key > max_key) begin
          max_key <= replay_key;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (|pop) begin
      expect_late <= any_released && popped_key < max_key && !popped_injected;
      expect_seq  <= count_seq;
    end
  end

  // A head that was already there last cycle and is still there must not
  // be passed over by a smaller popped key
  logic skipped;

  always_comb begin
    skipped = 1'b0;
    for (int q = 0; q < NUM_PORTS; q++) begin
      if (|pop && !pop[q] && head_seen[q] && head_valid[q] && key[q] < popped_key) begin
        skipped = 1'b1;
      end
    end
  end

  // ==========================================================================
  // Release tests on the present inputs
  // ==========================================================================

  logic     [NUM_PORTS-1:0] time_ok;
  logic     [NUM_PORTS-1:0] time_any;
  logic     [NUM_PORTS-1:0] aged;
  logic     [NUM_PORTS-1:0] horizon_ok;
  logic     [NUM_PORTS-1:0] smallest;
  logic     [NUM_PORTS-1:0] active_q;
  logic     [NUM_PORTS-1:0] joined;
  logic                     popped_passes;
  logic                     popped_time;
  seq_msg_t                 popped_data;

  // A new hold window reaches the time test three active cycles after it is
  // set, so a release may use the smallest window of the present cycle and
  // the last three cycles with a port active. The register resets to the
  // largest window, because the limit is invalid until it has been refilled.
  localparam int WINDOW_STAGES = 3;

  logic [HOLD_W-1:0] window_past  [WINDOW_STAGES];
  logic [HOLD_W-1:0] window_least;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int k = 0; k < WINDOW_STAGES; k++) begin
        window_past[k] <= '1;
      end
    end else if (|active) begin
      window_past[0] <= hold_window;
      for (int k = 1; k < WINDOW_STAGES; k++) begin
        window_past[k] <= window_past[k-1];
      end
    end
  end

  always_comb begin
    window_least = hold_window;
    for (int k = 0; k < WINDOW_STAGES; k++) begin
      if (window_past[k] < window_least) begin
        window_least = window_past[k];
      end
    end
  end

  for (genvar p = 0; p < NUM_PORTS; p++) begin : g_test
    assign time_ok[p] = {1'b0, tod} >= {1'b0, head[p].key_ts} + (TS_W + 1)'(hold_window);
    assign time_any[p] = {1'b0, tod} >= {1'b0, head[p].key_ts} + (TS_W + 1)'(window_least);
    assign aged[p]    = {1'b0, tod} >= {1'b0, head[p].key_ts} + HOLD_TOP;
  end

  always_comb begin
    for (int p = 0; p < NUM_PORTS; p++) begin
      horizon_ok[p] = 1'b1;
      smallest[p]   = head_valid[p];
      for (int q = 0; q < NUM_PORTS; q++) begin
        if (q != p && active[q] && !(head_valid[q] ? key[p] < key[q] : key[p] < mark[q])) begin
          horizon_ok[p] = 1'b0;
        end
        if (q != p && head_valid[q] && !(key[p] < key[q])) begin
          smallest[p] = 1'b0;
        end
      end
    end
  end

  always_comb begin
    popped_passes = 1'b1;
    popped_time   = 1'b0;
    popped_data   = '0;
    for (int p = 0; p < NUM_PORTS; p++) begin
      if (pop[p]) begin
        popped_passes         = time_any[p] || horizon_ok[p];
        popped_time           = time_any[p];
        popped_data.seq       = count_seq;
        popped_data.port      = PORT_W'(p);
        popped_data.injected  = head[p].injected;
        popped_data.priv_firm = head[p].priv_firm;
        popped_data.firm      = head[p].firm;
        popped_data.msg       = head[p].msg;
      end
    end
  end

  // ==========================================================================
  // Horizon floor, output count and wait
  // ==========================================================================

  // The floor is the largest key released by the horizon test alone. Only a
  // port that has joined since may release below it, and then only by rank.
  // A change of the hold window restarts the waits that the time test can
  // end, because the limit takes a new window three stages later.
  logic [    KEY_W-1:0] floor_key;
  logic                 floor_valid;
  logic [NUM_PORTS-1:0] rejoined;
  logic                 pending;
  logic [NUM_PORTS-1:0] due;
  logic [NUM_PORTS-1:0] due_time;
  logic [NUM_PORTS-1:0] due_horizon;
  logic [NUM_PORTS-1:0] due_aged;
  logic [NUM_PORTS-1:0] due_q;
  logic [NUM_PORTS-1:0] due_horizon_q;
  logic [NUM_PORTS-1:0] due_aged_q;
  logic                 steady;
  logic                 window_kept;
  logic [   WAIT_W-1:0] wait_any;
  logic [   WAIT_W-1:0] wait_time;
  logic [   WAIT_W-1:0] wait_horizon;
  logic [   WAIT_W-1:0] wait_aged;
  logic [     TS_W-1:0] tod_q;
  logic [   HOLD_W-1:0] hold_q;
  logic                 floor_held;

  assign joined = active & ~active_q;
  assign due = smallest & (time_ok | horizon_ok);
  assign due_time = smallest & time_ok;
  assign due_horizon = smallest & horizon_ok;
  assign due_aged = smallest & aged;
  assign window_kept = hold_window == hold_q;
  assign steady     = run && !standby && journal_ready && router_ready && joined == '0
                      && tod - tod_q < TOD_STEP_LIMIT;
  assign floor_held = !floor_valid || popped_key >= floor_key
                      || (|(pop & rejoined) && popped_key[KEY_W-1:PORT_W] >= floor_key[KEY_W-1:PORT_W]);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      active_q      <= '0;
      floor_valid   <= 1'b0;
      rejoined      <= '0;
      pending       <= 1'b0;
      due_q         <= '0;
      due_horizon_q <= '0;
      due_aged_q    <= '0;
      wait_any      <= '0;
      wait_time     <= '0;
      wait_horizon  <= '0;
      wait_aged     <= '0;
      tod_q         <= '0;
    end else begin
      active_q <= active;
      tod_q    <= tod;
      if (|pop && !popped_time && (!floor_valid || popped_key > floor_key)) begin
        floor_key   <= popped_key;
        floor_valid <= 1'b1;
        rejoined    <= joined;
      end else begin
        rejoined <= rejoined | joined;
      end
      pending       <= |pop || (pending && !fire);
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
    hold_q <= hold_window;
  end

  seq_msg_t expect_data;

  always_ff @(posedge clk) begin
    if (|pop) begin
      expect_data <= popped_data;
    end
  end

  // ==========================================================================
  // Time limit stages
  // ==========================================================================

  // Each stage is compared with the window it was built from. The stages
  // load only while a port is active, and the window can change in any
  // cycle.
  localparam int HALF = TS_W / 2;

  logic [   HOLD_W-1:0] hold_low;
  logic [   HOLD_W-1:0] hold_limit;
  logic [   HOLD_W-1:0] hold_flag;
  logic [     TS_W-1:0] tod_past;
  logic [     TS_W-1:0] key_ts_past    [NUM_PORTS];
  logic [NUM_PORTS-1:0] head_past;
  logic [       TS_W:0] tod_stage_wide;
  logic                 stage_below;
  logic                 borrow_below;
  logic                 limit_below;
  logic [NUM_PORTS-1:0] time_below;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      hold_low   <= '0;
      hold_limit <= '0;
      head_past  <= '0;
    end else begin
      if (|active) begin
        hold_low   <= hold_window;
        hold_limit <= hold_low;
      end
      head_past <= head_valid;
    end
    hold_flag <= hold_limit;
    tod_past  <= tod;
    for (int p = 0; p < NUM_PORTS; p++) begin
      key_ts_past[p] <= head[p].key_ts;
    end
  end

  assign tod_stage_wide = {1'b0, tod_stage};
  assign stage_below = {1'b0, tod_high, limit_low} + (TS_W + 1)'(hold_low) <= tod_stage_wide;
  assign borrow_below = {1'b0, tod_high - 1'b1, limit_low} + (TS_W + 1)'(hold_low) <= tod_stage_wide;
  assign limit_below = {1'b0, limit} + (TS_W + 1)'(hold_limit) <= tod_stage_wide;

  for (genvar p = 0; p < NUM_PORTS; p++) begin : g_time_below
    assign time_below[p] = {1'b0, key_ts_past[p]} + (TS_W + 1)'(hold_flag) <= {1'b0, tod_past};
  end

  // ==========================================================================
  // Properties
  // ==========================================================================

  tod_stage_behind :
  assert property (@(posedge clk) disable iff (!rst_n) tod_stage <= tod);

  tod_high_behind :
  assert property (@(posedge clk) disable iff (!rst_n) tod_high <= tod_stage[TS_W-1:HALF]);

  tod_high_less_behind :
  assert property (@(posedge clk) disable iff (!rst_n)
      tod_high_less == '1 || tod_high_less < tod_high);

  limit_low_behind :
  assert property (@(posedge clk) disable iff (!rst_n) !limit_borrow |-> stage_below);

  limit_borrow_behind :
  assert property (@(posedge clk) disable iff (!rst_n)
      limit_borrow && tod_high != '0 |-> borrow_below);

  limit_behind :
  assert property (@(posedge clk) disable iff (!rst_n) limit_valid |-> limit_below);

  time_flag_behind :
  assert property (@(posedge clk) disable iff (!rst_n) (time_flag & head_past & ~time_below) == '0);

  one_pop :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(pop));

  pop_has_head :
  assert property (@(posedge clk) disable iff (!rst_n) (pop & ~head_valid) == '0);

  no_release_stopped :
  assert property (@(posedge clk) disable iff (!rst_n) |pop |-> run);

  release_frees_output :
  assert property (@(posedge clk) disable iff (!rst_n) |pop |-> !out_valid || fire);

  pop_into_empty_output :
  assert property (@(posedge clk) disable iff (!rst_n)
      |pop |-> !out_valid && journal_ready && router_ready);

  no_release_in_standby :
  assert property (@(posedge clk) disable iff (!rst_n) standby |-> !(|pop));

  replay_only_in_standby :
  assert property (@(posedge clk) disable iff (!rst_n) replay_valid |-> standby && !(|pop));

  smallest_head :
  assert property (@(posedge clk) disable iff (!rst_n) |pop |-> !skipped);

  pop_loads_output :
  assert property (@(posedge clk) disable iff (!rst_n) |pop |=> out_valid && out_data.port == $past(
      popped_port
  ));

  output_from_pop :
  assert property (@(posedge clk) disable iff (!rst_n) out_valid && !$past(
      out_valid && !fire
  ) |-> $past(
      |pop
  ));

  late_is_below_frontier :
  assert property (@(posedge clk) disable iff (!rst_n) |pop |=> out_data.msg.late == expect_late);

  in_order_unless_late :
  assert property (@(posedge clk) disable iff (!rst_n)
      |pop && !popped_injected && any_released && popped_key < max_key |=> out_data.msg.late);

  consecutive_seq :
  assert property (@(posedge clk) disable iff (!rst_n) |pop |=> out_data.seq == expect_seq);

  release_rule :
  assert property (@(posedge clk) disable iff (!rst_n) |pop |-> popped_passes);

  horizon_floor :
  assert property (@(posedge clk) disable iff (!rst_n) |pop |-> floor_held);

  one_output_per_pop :
  assert property (@(posedge clk) disable iff (!rst_n) out_valid == pending);

  output_is_popped_head :
  assert property (@(posedge clk) disable iff (!rst_n)
      out_valid |-> out_data.seq == expect_data.seq && out_data.port == expect_data.port
          && out_data.injected == expect_data.injected && out_data.priv_firm == expect_data.priv_firm
          && out_data.firm == expect_data.firm && out_data.msg.client_id == expect_data.msg.client_id
          && out_data.msg.timestamp == expect_data.msg.timestamp
          && out_data.msg.session == expect_data.msg.session);

  release_bound :
  assert property (@(posedge clk) disable iff (!rst_n) wait_any <= WAIT_W'(BOUND_ANY));

  release_bound_time :
  assert property (@(posedge clk) disable iff (!rst_n) wait_time <= WAIT_W'(BOUND_TIME));

  release_bound_horizon :
  assert property (@(posedge clk) disable iff (!rst_n) wait_horizon <= WAIT_W'(BOUND_HORIZON));

  release_bound_aged :
  assert property (@(posedge clk) disable iff (!rst_n) wait_aged <= WAIT_W'(BOUND_AGED));

  output_stable :
  assert property (@(posedge clk) disable iff (!rst_n) out_valid && !fire |=> out_valid && $stable(
      out_data
  ));

endmodule
