// ============================================================================
// hsm_seq_horizon.sv : pipelined minimum of empty ports' watermark keys
// ============================================================================

module hsm_seq_horizon
  import hsm_pkg::*;
#(
    parameter int NUM_PORTS = hsm_pkg::NUM_PORTS,
    parameter int KEY_W     = TS_W + PORT_W
) (
    input  logic                 clk,
    input  logic                 rst_n,
    input  logic                 enable,
    input  logic [NUM_PORTS-1:0] leaf_valid,
    input  logic [    KEY_W-1:0] leaf_key  [NUM_PORTS],
    output logic                 min_valid,
    output logic [    KEY_W-1:0] min_key,
    output logic [NUM_PORTS-1:0] min_mask
);

  localparam int STAGES = $clog2(NUM_PORTS);
  localparam int RANK_W = KEY_W - TS_W;

  // Timestamp order as {less, equal}, from byte compares merged in a tree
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

  function automatic logic key_less(logic [KEY_W-1:0] a, logic [KEY_W-1:0] b);
    logic [1:0] order;
    order = ts_order(a[KEY_W-1:RANK_W], b[KEY_W-1:RANK_W]);
    return order[1] || (order[0] && a[RANK_W-1:0] < b[RANK_W-1:0]);
  endfunction

  // ==========================================================================
  // Tree, one compare level per register stage
  // ==========================================================================

  // Heap order: node 1 is the root, node n has children 2n and 2n+1, and
  // children from NUM_PORTS upwards are the leaves.
  logic [   STAGES-1:1] enable_history;
  logic [   STAGES-1:0] level_sample;
  logic [NUM_PORTS-1:1] node_valid;
  logic [    KEY_W-1:0] node_key       [1:NUM_PORTS-1];
  logic [NUM_PORTS-1:0] stage_mask     [     1:STAGES];

  // The leaf level rests with enable low. Each level above it loads until
  // the last sample has passed it, so a rest freezes the tree within four
  // cycles and the sampled set stays beside its minimum.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      enable_history <= '0;
    end else if ((STAGES - 1)'({enable_history, enable}) != enable_history) begin
      enable_history <= (STAGES - 1)'({enable_history, enable});
    end
  end

  assign level_sample[0] = enable;

  for (genvar l = 1; l < STAGES; l++) begin : g_level
    assign level_sample[l] = level_sample[l-1] || enable_history[l];
  end

  for (genvar n = 1; n < NUM_PORTS; n++) begin : g_node

    logic             left_valid;
    logic             right_valid;
    logic [KEY_W-1:0] left_key;
    logic [KEY_W-1:0] right_key;
    logic             take_right;
    logic             valid_next;
    logic             sample;

    if (2 * n >= NUM_PORTS) begin : g_leaves
      assign sample      = level_sample[0];
      assign left_valid  = leaf_valid[2*n-NUM_PORTS];
      assign right_valid = leaf_valid[2*n+1-NUM_PORTS];
      assign left_key    = leaf_key[2*n-NUM_PORTS];
      assign right_key   = leaf_key[2*n+1-NUM_PORTS];
    end else begin : g_nodes
      assign sample      = level_sample[STAGES-$clog2(n+1)];
      assign left_valid  = node_valid[2*n];
      assign right_valid = node_valid[2*n+1];
      assign left_key    = node_key[2*n];
      assign right_key   = node_key[2*n+1];
    end

    assign take_right = right_valid && (!left_valid || key_less(right_key, left_key));

    assign valid_next = left_valid || right_valid;

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        node_valid[n] <= 1'b0;
      end else if (sample) begin
        node_valid[n] <= valid_next;
      end
    end

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        node_key[n] <= '0;
      end else if (sample && valid_next) begin
        node_key[n] <= take_right ? right_key : left_key;
      end
    end

  end

  // Sampled set of leaves, carried beside the tree
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      stage_mask[1] <= '0;
    end else if (enable) begin
      if (leaf_valid != stage_mask[1]) begin
        stage_mask[1] <= leaf_valid;
      end
    end
  end

  for (genvar s = 2; s <= STAGES; s++) begin : g_mask
    always_ff @(posedge clk) begin
      if (!rst_n) begin
        stage_mask[s] <= '0;
      end else if (level_sample[s-1]) begin
        stage_mask[s] <= stage_mask[s-1];
      end
    end
  end

  assign min_valid = node_valid[1];
  assign min_key   = node_key[1];
  assign min_mask  = stage_mask[STAGES];

endmodule
