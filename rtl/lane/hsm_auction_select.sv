// ============================================================================
// hsm_auction_select.sv : best uncross candidate, pipelined
// ============================================================================

module hsm_auction_select #(
    parameter int KEY_W = 100
) (
    input  logic             clk,
    input  logic             rst_n,
    input  logic             clear,
    input  logic             key_valid,
    input  logic [KEY_W-1:0] key      [5],
    input  logic             finish,
    output logic [KEY_W-1:0] winner
);

  localparam int CHUNK_W = 20;
  localparam int CHUNKS = (KEY_W + CHUNK_W - 1) / CHUNK_W;
  localparam int PADDED_W = CHUNKS * CHUNK_W;
  localparam int REST = 4;

  typedef logic [KEY_W-1:0] key_t;

  typedef struct packed {
    logic [CHUNKS-1:0] greater;
    logic [CHUNKS-1:0] equal;
  } order_t;

  // ==========================================================================
  // Helpers
  // ==========================================================================

  function automatic order_t chunk_order(input key_t a, input key_t b);
    logic [PADDED_W-1:0] wide_a;
    logic [PADDED_W-1:0] wide_b;
    order_t order;
    wide_a = PADDED_W'(a);
    wide_b = PADDED_W'(b);
    for (int c = 0; c < CHUNKS; c++) begin
      order.greater[c] = wide_a[c*CHUNK_W+:CHUNK_W] > wide_b[c*CHUNK_W+:CHUNK_W];
      order.equal[c]   = wide_a[c*CHUNK_W+:CHUNK_W] == wide_b[c*CHUNK_W+:CHUNK_W];
    end
    return order;
  endfunction

  // First operand wins a tie, which only equal keys can reach
  function automatic logic first_wins(input order_t order);
    logic wins;
    wins = 1'b1;
    for (int c = 0; c < CHUNKS; c++) begin
      wins = order.greater[c] || (order.equal[c] && wins);
    end
    return wins;
  endfunction

  // ==========================================================================
  // Best candidate of a quad
  // ==========================================================================

  // Three rounds of chunk compare and select
  logic pick1_valid;
  order_t pick1_order[2];
  key_t pick1_a[2];
  key_t pick1_b[2];
  key_t pick1_rest;

  logic win1_valid;
  key_t win1[2];
  key_t win1_rest;

  logic pick2_valid;
  order_t pick2_order;
  key_t pick2_a;
  key_t pick2_b;
  key_t pick2_rest;

  logic win2_valid;
  key_t win2;
  key_t win2_rest;

  logic pick3_valid;
  order_t pick3_order;
  key_t pick3_a;
  key_t pick3_b;

  logic best_valid;
  key_t best;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      pick1_valid <= 1'b0;
      win1_valid  <= 1'b0;
      pick2_valid <= 1'b0;
      win2_valid  <= 1'b0;
      pick3_valid <= 1'b0;
      best_valid  <= 1'b0;
    end else if (key_valid || pick1_valid || win1_valid || pick2_valid || win2_valid ||
                 pick3_valid || best_valid) begin
      pick1_valid <= key_valid;
      win1_valid  <= pick1_valid;
      pick2_valid <= win1_valid;
      win2_valid  <= pick2_valid;
      pick3_valid <= win2_valid;
      best_valid  <= pick3_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (key_valid) begin
      for (int p = 0; p < 2; p++) begin
        pick1_order[p] <= chunk_order(key[2*p], key[2*p+1]);
        pick1_a[p]     <= key[2*p];
        pick1_b[p]     <= key[2*p+1];
      end
      pick1_rest <= key[REST];
    end
  end

  always_ff @(posedge clk) begin
    if (pick1_valid) begin
      for (int p = 0; p < 2; p++) begin
        win1[p] <= first_wins(pick1_order[p]) ? pick1_a[p] : pick1_b[p];
      end
      win1_rest <= pick1_rest;
    end
  end

  always_ff @(posedge clk) begin
    if (win1_valid) begin
      pick2_order <= chunk_order(win1[0], win1[1]);
      pick2_a     <= win1[0];
      pick2_b     <= win1[1];
      pick2_rest  <= win1_rest;
    end
  end

  always_ff @(posedge clk) begin
    if (pick2_valid) begin
      win2      <= first_wins(pick2_order) ? pick2_a : pick2_b;
      win2_rest <= pick2_rest;
    end
  end

  always_ff @(posedge clk) begin
    if (win2_valid) begin
      pick3_order <= chunk_order(win2, win2_rest);
      pick3_a     <= win2;
      pick3_b     <= win2_rest;
    end
  end

  always_ff @(posedge clk) begin
    if (pick3_valid) begin
      best <= first_wins(pick3_order) ? pick3_a : pick3_b;
    end
  end

  // ==========================================================================
  // Running best
  // ==========================================================================

  // Two accumulators take the quads in turn, so each has two cycles for its
  // compare and select. The order is total, so the split does not change
  // the winner.
  logic turn;
  logic merge_valid;
  logic merge_turn;
  order_t merge_order;
  key_t merge_candidate;
  key_t running[2];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      turn <= 1'b0;
    end else if (clear || best_valid) begin
      turn <= best_valid && !turn;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      merge_valid <= 1'b0;
    end else if (best_valid || merge_valid) begin
      merge_valid <= best_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (best_valid) begin
      merge_order     <= chunk_order(best, running[turn]);
      merge_candidate <= best;
      merge_turn      <= turn;
    end
  end

  for (genvar a = 0; a < 2; a++) begin : g_running
    logic take;
    assign take = merge_valid && (merge_turn == 1'(a)) && first_wins(merge_order);
    always_ff @(posedge clk) begin
      if (clear || take) begin
        running[a] <= take ? merge_candidate : '0;
      end
    end
  end

  // ==========================================================================
  // Final compare
  // ==========================================================================

  order_t final_order;
  key_t   final_a;
  key_t   final_b;

  always_ff @(posedge clk) begin
    if (finish) begin
      final_order <= chunk_order(running[0], running[1]);
      final_a     <= running[0];
      final_b     <= running[1];
    end
  end

  assign winner = first_wins(final_order) ? final_a : final_b;

endmodule
