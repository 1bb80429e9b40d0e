// ============================================================================
// hsm_auction.sv : uncross price search of one lane
// ============================================================================

module hsm_auction
  import hsm_pkg::*;
#(
    parameter int LEVELS = NUM_LEVELS,
    parameter int CUM_W = 41,
    localparam int LEVEL_TOTAL_W = TOTAL_W + 1,
    localparam int REF_W = PRICE_W + 2,
    localparam int QUAD_W = $clog2(LEVELS) - 2
) (
    input  logic                                         clk,
    input  logic                                         rst_n,
    input  logic                                         start,
    input  logic signed [  REF_W-1:0]                    ref_level,
    input  logic                                         quad_valid,
    input  logic                                         quad_side,
    input  logic        [ QUAD_W-1:0]                    quad_index,
    input  logic        [        3:0][LEVEL_TOTAL_W-1:0] quad_total,
    input  logic                                         side_end,
    output logic                                         quad_ready,
    output logic                                         busy,
    output logic                                         result_valid,
    output logic                                         crossed,
    output logic        [LEVEL_W-1:0]                    price_level,
    output logic        [  CUM_W-1:0]                    volume,
    output logic        [  CUM_W-1:0]                    imbalance,
    output logic                                         surplus_side
);

  // ==========================================================================
  // Widths and types
  // ==========================================================================

  localparam int QUADS = LEVELS / 4;
  localparam int SPOT_W = LEVEL_W + 2;
  localparam int DIST_W = LEVEL_W + 1;
  localparam int CANDIDATES = 5;
  localparam int GAP = 4;
  localparam int LOW_W = (CUM_W + 1) / 2;
  localparam int HIGH_W = CUM_W - LOW_W;
  localparam int TOTAL_HIGH_W = LEVEL_TOTAL_W - LOW_W;
  localparam int CARRY_W = 3;
  localparam int TURN_CYCLES = 2;
  localparam int DRAIN_CYCLES = 14;
  localparam int WAIT_W = 4;

  // Larger is better, so one unsigned compare applies every rule in turn
  typedef struct packed {
    logic [CUM_W-1:0]   volume;
    logic [CUM_W-1:0]   balance;
    logic [DIST_W-1:0]  nearness;
    logic [LEVEL_W-1:0] lowness;
    logic               surplus;
  } candidate_t;

  localparam int KEY_W = $bits(candidate_t);

  // Quad sums keep their halves apart, with room for the carries of up to
  // four low halves, so no add inside a quad is wider than LOW_W + 2 bits.
  typedef struct packed {
    logic [TOTAL_HIGH_W:0] high;
    logic [LOW_W:0]        low;
  } pair_t;

  typedef struct packed {
    logic [TOTAL_HIGH_W+1:0] high;
    logic [LOW_W+1:0]        low;
  } part_t;

  typedef struct packed {
    logic [CUM_W-1:0] below;
    part_t [3:0]      part;
  } scratch_t;

  localparam int SCRATCH_W = $bits(scratch_t);

  // A running low half plus a quad low half. The upper part is formed for
  // both carries and picked by the carry of the lower part, which bounds the
  // carry chain whatever adder synthesis picks.
  localparam int SPLIT_W = (LOW_W + CARRY_W) / 2;
  localparam int UPPER_W = LOW_W + CARRY_W - SPLIT_W;

  function automatic logic [LOW_W+CARRY_W-1:0] low_sum(logic [LOW_W-1:0] running,
                                                       logic [LOW_W+1:0] add);
    logic [  SPLIT_W:0] lower;
    logic [UPPER_W-1:0] upper;
    logic [UPPER_W-1:0] upper_carry;
    lower = {1'b0, running[SPLIT_W-1:0]} + {1'b0, add[SPLIT_W-1:0]};
    upper = UPPER_W'(running[LOW_W-1:SPLIT_W]) + UPPER_W'(add[LOW_W+1:SPLIT_W]);
    upper_carry = UPPER_W'(running[LOW_W-1:SPLIT_W]) + UPPER_W'(add[LOW_W+1:SPLIT_W]) + 1'b1;
    return {lower[SPLIT_W] ? upper_carry : upper, lower[SPLIT_W-1:0]};
  endfunction

  typedef enum logic [2:0] {
    S_IDLE,
    S_OFFER,
    S_TURN,
    S_BID,
    S_DRAIN,
    S_FINAL,
    S_RESULT
  } state_e;

  // ==========================================================================
  // Helpers
  // ==========================================================================

  function automatic pair_t total_pair(input logic [LEVEL_TOTAL_W-1:0] total);
    pair_t pair;
    pair.high = (TOTAL_HIGH_W + 1)'(total[LEVEL_TOTAL_W-1:LOW_W]);
    pair.low  = (LOW_W + 1)'(total[LOW_W-1:0]);
    return pair;
  endfunction

  function automatic pair_t pair_sum(input logic [LEVEL_TOTAL_W-1:0] a,
                                     input logic [LEVEL_TOTAL_W-1:0] b);
    pair_t sum;
    sum.high = (TOTAL_HIGH_W + 1)'(a[LEVEL_TOTAL_W-1:LOW_W]) + (TOTAL_HIGH_W + 1)'(b[LEVEL_TOTAL_W-1:LOW_W]);
    sum.low = (LOW_W + 1)'(a[LOW_W-1:0]) + (LOW_W + 1)'(b[LOW_W-1:0]);
    return sum;
  endfunction

  function automatic part_t pair_part(input pair_t a);
    return '{high: (TOTAL_HIGH_W + 2)'(a.high), low: (LOW_W + 2)'(a.low)};
  endfunction

  function automatic part_t part_sum(input pair_t a, input pair_t b);
    part_t sum;
    sum.high = (TOTAL_HIGH_W + 2)'(a.high) + (TOTAL_HIGH_W + 2)'(b.high);
    sum.low  = (LOW_W + 2)'(a.low) + (LOW_W + 2)'(b.low);
    return sum;
  endfunction

  function automatic logic [DIST_W-1:0] distance(input logic [LEVEL_W-1:0] from,
                                                 input logic signed [SPOT_W-1:0] to);
    logic signed [SPOT_W-1:0] up;
    logic [DIST_W-1:0] down;
    up   = $signed({2'b00, from}) - to;
    down = DIST_W'(to - $signed({2'b00, from}));
    return up[SPOT_W-1] ? down : DIST_W'(up);
  endfunction

  // ==========================================================================
  // Control
  // ==========================================================================

  state_e state;
  state_e state_n;
  logic [WAIT_W-1:0] wait_count;
  logic take_quad;
  logic take_end;
  logic offer_take;
  logic bid_take;
  logic begin_uncross;
  logic unused_side;

  assign quad_ready = (state == S_OFFER) || (state == S_BID);
  assign busy = (state != S_IDLE);
  assign result_valid = (state == S_RESULT);
  assign take_quad = quad_ready && quad_valid;
  assign take_end = quad_ready && side_end;
  assign offer_take = take_quad && (state == S_OFFER);
  assign bid_take = take_quad && (state == S_BID);
  assign begin_uncross = start && (state == S_IDLE);

  // The pass gives the side, the checker compares quad_side with it
  assign unused_side = quad_side;

  always_comb begin
    state_n = state;
    case (state)
      S_IDLE:   if (start) state_n = S_OFFER;
      S_OFFER:  if (take_end) state_n = S_TURN;
      S_TURN:   if (wait_count == '0) state_n = S_BID;
      S_BID:    if (take_end) state_n = S_DRAIN;
      S_DRAIN:  if (wait_count == '0) state_n = S_FINAL;
      S_FINAL:  state_n = S_RESULT;
      S_RESULT: state_n = S_IDLE;
      default:  state_n = S_IDLE;
    endcase
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      state <= S_IDLE;
    end else if (state_n != state) begin
      state <= state_n;
    end
  end

  // The bid pass waits until the last offer word is written, and the result
  // until the last bid quad has reached the running best.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      wait_count <= '0;
    end else if (take_end || (wait_count != '0)) begin
      if (take_end) begin
        wait_count <= (state == S_OFFER) ? WAIT_W'(TURN_CYCLES - 1) : WAIT_W'(DRAIN_CYCLES - 1);
      end else begin
        wait_count <= wait_count - WAIT_W'(1);
      end
    end
  end

  // ==========================================================================
  // Uncross setup
  // ==========================================================================

  // The reference is clamped to one level outside the band. Every distance
  // beyond an edge grows with the same levels in the same order, so the
  // choice is that of the unclamped reference.
  logic signed [SPOT_W-1:0] spot;
  logic [QUADS-1:0] offer_map;
  logic [QUAD_W-1:0] last_index;
  logic last_valid;
  logic ref_below;
  logic ref_above;

  assign ref_below = ref_level[REF_W-1];
  assign ref_above = !ref_level[REF_W-1] && (ref_level[REF_W-2:LEVEL_W] != '0);

  always_ff @(posedge clk) begin
    if (begin_uncross) begin
      if (ref_below) begin
        spot <= -SPOT_W'(1);
      end else if (ref_above) begin
        spot <= SPOT_W'(LEVELS);
      end else begin
        spot <= SPOT_W'(ref_level[LEVEL_W-1:0]);
      end
    end
  end

  // One enable a bit, which synthesis leaves without a gate, so the map
  // has a gate of its own. It is open in reset for the synchronous reset.
  logic offer_map_load;
  logic offer_map_clk;

  assign offer_map_load = begin_uncross || offer_take;

  hsm_clock_gate u_offer_map_gate (
      .clk      (clk),
      .enable   (offer_map_load || !rst_n),
      .gated_clk(offer_map_clk)
  );

  always_ff @(posedge offer_map_clk) begin
    if (!rst_n) begin
      offer_map <= '0;
    end else if (offer_map_load) begin
      for (int q = 0; q < QUADS; q++) begin
        if (begin_uncross) begin
          offer_map[q] <= 1'b0;
        end else if (quad_index == QUAD_W'(q)) begin
          offer_map[q] <= 1'b1;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      last_valid <= 1'b0;
    end else if (begin_uncross || bid_take) begin
      last_valid <= bid_take;
    end
  end

  always_ff @(posedge clk) begin
    if (bid_take) begin
      last_index <= quad_index;
    end
  end

  // ==========================================================================
  // Stage 0: quad taken
  // ==========================================================================

  logic in_valid;
  logic in_bid;
  logic [3:0][LEVEL_TOTAL_W-1:0] in_total;
  logic [QUAD_W-1:0] in_index;
  logic in_has_offer;
  logic [QUAD_W-1:0] in_above;
  logic in_above_valid;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      in_valid <= 1'b0;
    end else if (take_quad || in_valid) begin
      in_valid <= take_quad;
    end
  end

  always_ff @(posedge clk) begin
    if (take_quad) begin
      in_bid         <= (state == S_BID);
      in_total       <= quad_total;
      in_index       <= quad_index;
      in_has_offer   <= offer_map[quad_index];
      in_above       <= last_index;
      in_above_valid <= last_valid && (state == S_BID);
    end
  end

  // ==========================================================================
  // Stage 1: pair sums, scratch read
  // ==========================================================================

  logic pair_valid;
  logic pair_bid;
  pair_t pair_low;
  pair_t pair_high;
  pair_t pair_near;
  logic [LEVEL_TOTAL_W-1:0] pair_edge;
  logic [LEVEL_TOTAL_W-1:0] pair_inner;
  logic [QUAD_W-1:0] pair_index;
  logic pair_has_offer;
  logic pair_gap;
  logic signed [SPOT_W-1:0] pair_gap_low;
  logic signed [SPOT_W-1:0] pair_gap_high;

  logic scratch_read;
  logic scratch_write;
  logic [QUAD_W-1:0] scratch_waddr;
  scratch_t scratch_wdata;
  scratch_t scratch_rdata;

  pair_t near_sum;

  assign scratch_read = in_valid && in_bid && in_has_offer;
  assign near_sum = in_bid ? pair_sum(
      in_total[2], in_total[3]
  ) : pair_sum(
      in_total[0], in_total[1]
  );

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      pair_valid <= 1'b0;
    end else if (in_valid || pair_valid) begin
      pair_valid <= in_valid;
    end
  end

  // Offers keep the levels 0 and 2 for the prefix sums, bids 3 and 1 for
  // the suffix sums. pair_near is the pair that the third sum builds on, a
  // copy that keeps the pass select out of the stage 2 adder.
  always_ff @(posedge clk) begin
    if (in_valid) begin
      pair_bid <= in_bid;
      pair_low <= pair_sum(in_total[0], in_total[1]);
      pair_high <= pair_sum(in_total[2], in_total[3]);
      pair_near <= near_sum;
      pair_edge <= in_bid ? in_total[3] : in_total[0];
      pair_inner <= in_bid ? in_total[1] : in_total[2];
      pair_index <= in_index;
      pair_has_offer <= in_has_offer;
      pair_gap <= in_above_valid && ({1'b0, in_above} > {1'b0, in_index} + (QUAD_W + 1)'(1));
      pair_gap_low <= $signed(SPOT_W'({in_index, 2'b00})) + SPOT_W'(4);
      pair_gap_high <= $signed(SPOT_W'({in_above, 2'b00})) - SPOT_W'(1);
    end
  end

  hsm_ram_1r1w #(
      .DEPTH(QUADS),
      .WIDTH(SCRATCH_W)
  ) u_scratch (
      .clk  (clk),
      .re   (scratch_read),
      .raddr(in_index),
      .rdata(scratch_rdata),
      .we   (scratch_write),
      .waddr(scratch_waddr),
      .wdata(scratch_wdata)
  );

  // ==========================================================================
  // Stage 2: quad parts, supply floor
  // ==========================================================================

  // part[i] is the offer total of levels 0 to i of the quad in the offer
  // pass, and the bid total of levels i to 3 in the bid pass.
  logic part_valid;
  logic part_bid;
  part_t [3:0] part;
  logic [QUAD_W-1:0] part_index;
  logic part_gap;
  logic [LEVEL_W-1:0] part_gap_level;
  logic [CUM_W-1:0] part_below;
  part_t [3:0] part_supply;

  part_t part_third;
  part_t part_whole;
  logic [LEVEL_W-1:0] gap_level;

  // Running supply, low half one stage ahead of the high half. The offer
  // pass adds every quad. The bid pass steps it down to the supply below
  // each offer quad it meets, which is the supply of every level down to
  // the next offer quad.
  logic [LOW_W-1:0] supply_low;
  logic [HIGH_W-1:0] supply_high;
  logic [LOW_W+CARRY_W-1:0] supply_low_sum;
  logic part_offer_valid;
  logic pair_offer_read;

  assign part_third = part_sum(pair_near, total_pair(pair_inner));
  assign part_whole = part_sum(pair_low, pair_high);

  always_comb begin
    if (pair_gap_high < spot) begin
      gap_level = pair_gap_high[LEVEL_W-1:0];
    end else if (pair_gap_low > spot) begin
      gap_level = pair_gap_low[LEVEL_W-1:0];
    end else begin
      gap_level = spot[LEVEL_W-1:0];
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      part_valid <= 1'b0;
    end else if (pair_valid || part_valid) begin
      part_valid <= pair_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (pair_valid) begin
      part_bid       <= pair_bid;
      part[0]        <= pair_bid ? part_whole : pair_part(total_pair(pair_edge));
      part[1]        <= pair_bid ? part_third : pair_part(pair_low);
      part[2]        <= pair_bid ? pair_part(pair_high) : part_third;
      part[3]        <= pair_bid ? pair_part(total_pair(pair_edge)) : part_whole;
      part_index     <= pair_index;
      part_gap       <= pair_gap;
      part_gap_level <= gap_level;
    end
  end

  always_ff @(posedge clk) begin
    if (pair_valid && pair_bid) begin
      part_below  <= pair_has_offer ? scratch_rdata.below : {supply_high, supply_low};
      part_supply <= pair_has_offer ? scratch_rdata.part : '0;
    end
  end

  assign part_offer_valid = part_valid && !part_bid;
  assign pair_offer_read  = pair_valid && pair_bid && pair_has_offer;
  assign supply_low_sum   = low_sum(supply_low, part[3].low);

  always_ff @(posedge clk) begin
    if (begin_uncross || part_offer_valid || pair_offer_read) begin
      if (begin_uncross) begin
        supply_low <= '0;
      end else if (part_offer_valid) begin
        supply_low <= supply_low_sum[LOW_W-1:0];
      end else begin
        supply_low <= scratch_rdata.below[LOW_W-1:0];
      end
    end
  end

  // ==========================================================================
  // Stage 3: offer word written, low halves of the curves
  // ==========================================================================

  logic store_valid;
  part_t [3:0] store_part;
  logic [QUAD_W-1:0] store_index;
  logic [LOW_W-1:0] store_below_low;
  logic [CARRY_W-1:0] store_carry;
  logic [TOTAL_HIGH_W+1:0] store_add_high;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      store_valid <= 1'b0;
    end else if (part_offer_valid || store_valid) begin
      store_valid <= part_offer_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (part_offer_valid) begin
      store_part      <= part;
      store_index     <= part_index;
      store_below_low <= supply_low;
      store_carry     <= supply_low_sum[LOW_W+:CARRY_W];
      store_add_high  <= part[3].high;
    end
  end

  always_ff @(posedge clk) begin
    if (begin_uncross || store_valid || pair_offer_read) begin
      if (begin_uncross) begin
        supply_high <= '0;
      end else if (store_valid) begin
        supply_high <= supply_high + HIGH_W'(store_add_high) + HIGH_W'(store_carry);
      end else begin
        supply_high <= scratch_rdata.below[CUM_W-1:LOW_W];
      end
    end
  end

  assign scratch_write = store_valid;
  assign scratch_waddr = store_index;
  assign scratch_wdata = '{below: {supply_high, store_below_low}, part: store_part};

  // Candidates 0 to 3 are the levels of the quad, candidate 4 the empty
  // quads between this quad and the one taken before it. Running demand,
  // low half one stage ahead of the high half.
  logic split_valid;
  logic [CANDIDATES-1:0][LOW_W-1:0] split_demand_low;
  logic [CANDIDATES-1:0][CARRY_W-1:0] split_demand_carry;
  logic [CANDIDATES-1:0][TOTAL_HIGH_W+1:0] split_demand_add;
  logic [CANDIDATES-1:0][LOW_W-1:0] split_supply_low;
  logic [CANDIDATES-1:0][CARRY_W-1:0] split_supply_carry;
  logic [CANDIDATES-1:0][TOTAL_HIGH_W+1:0] split_supply_add;
  logic [HIGH_W-1:0] split_below_high;
  logic [CANDIDATES-1:0][DIST_W-1:0] split_dist;
  logic [CANDIDATES-1:0][LEVEL_W-1:0] split_level;
  logic split_gap;

  logic [LOW_W-1:0] demand_low;
  logic [HIGH_W-1:0] demand_high;
  logic [CANDIDATES-1:0][LOW_W+CARRY_W-1:0] demand_low_sum;
  logic [CANDIDATES-1:0][LOW_W+CARRY_W-1:0] supply_level_low;
  logic [CANDIDATES-1:0][TOTAL_HIGH_W+1:0] demand_add;
  logic [CANDIDATES-1:0][TOTAL_HIGH_W+1:0] supply_add;
  logic [CANDIDATES-1:0][LEVEL_W-1:0] level;
  logic part_bid_valid;

  assign part_bid_valid = part_valid && part_bid;

  always_comb begin
    for (int i = 0; i < 4; i++) begin
      demand_low_sum[i] = low_sum(demand_low, part[i].low);
      demand_add[i] = part[i].high;
      supply_level_low[i] = low_sum(part_below[LOW_W-1:0], part_supply[i].low);
      supply_add[i] = part_supply[i].high;
      level[i] = {part_index, 2'(i)};
    end
    demand_low_sum[GAP] = (LOW_W + CARRY_W)'(demand_low);
    demand_add[GAP] = '0;
    supply_level_low[GAP] = supply_level_low[3];
    supply_add[GAP] = supply_add[3];
    level[GAP] = part_gap_level;
  end

  always_ff @(posedge clk) begin
    if (begin_uncross || part_bid_valid) begin
      demand_low <= part_bid_valid ? demand_low_sum[0][LOW_W-1:0] : '0;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      split_valid <= 1'b0;
    end else if (part_bid_valid || split_valid) begin
      split_valid <= part_bid_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (part_bid_valid) begin
      for (int i = 0; i < CANDIDATES; i++) begin
        split_demand_low[i]   <= demand_low_sum[i][LOW_W-1:0];
        split_demand_carry[i] <= demand_low_sum[i][LOW_W+:CARRY_W];
        split_demand_add[i]   <= demand_add[i];
        split_supply_low[i]   <= supply_level_low[i][LOW_W-1:0];
        split_supply_carry[i] <= supply_level_low[i][LOW_W+:CARRY_W];
        split_supply_add[i]   <= supply_add[i];
        split_dist[i]         <= distance(level[i], spot);
        split_level[i]        <= level[i];
      end
      split_below_high <= part_below[CUM_W-1:LOW_W];
      split_gap        <= part_gap;
    end
  end

  // ==========================================================================
  // Stage 4: high halves of the curves
  // ==========================================================================

  logic curve_valid;
  logic [CANDIDATES-1:0][CUM_W-1:0] curve_demand;
  logic [CANDIDATES-1:0][CUM_W-1:0] curve_supply;
  logic [CANDIDATES-1:0][DIST_W-1:0] curve_dist;
  logic [CANDIDATES-1:0][LEVEL_W-1:0] curve_level;
  logic curve_gap;

  logic [CANDIDATES-1:0][HIGH_W-1:0] demand_high_sum;
  logic [CANDIDATES-1:0][HIGH_W-1:0] supply_high_sum;

  always_comb begin
    for (int i = 0; i < CANDIDATES; i++) begin
      demand_high_sum[i] = demand_high + HIGH_W'(split_demand_add[i]) +
                           HIGH_W'(split_demand_carry[i]);
      supply_high_sum[i] = split_below_high + HIGH_W'(split_supply_add[i]) +
                           HIGH_W'(split_supply_carry[i]);
    end
  end

  always_ff @(posedge clk) begin
    if (begin_uncross || split_valid) begin
      demand_high <= split_valid ? demand_high_sum[0] : '0;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      curve_valid <= 1'b0;
    end else if (split_valid || curve_valid) begin
      curve_valid <= split_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (split_valid) begin
      for (int i = 0; i < CANDIDATES; i++) begin
        curve_demand[i] <= {demand_high_sum[i], split_demand_low[i]};
        curve_supply[i] <= {supply_high_sum[i], split_supply_low[i]};
        curve_dist[i]   <= split_dist[i];
        curve_level[i]  <= split_level[i];
      end
      curve_gap <= split_gap;
    end
  end

  // ==========================================================================
  // Stage 5: low halves of the differences, high halves for both borrows
  // ==========================================================================

  logic diff_valid;
  logic [CANDIDATES-1:0][CUM_W-1:0] diff_demand;
  logic [CANDIDATES-1:0][CUM_W-1:0] diff_supply;
  logic [CANDIDATES-1:0][LOW_W:0] diff_excess_demand;
  logic [CANDIDATES-1:0][LOW_W:0] diff_excess_supply;
  logic [CANDIDATES-1:0][HIGH_W:0] diff_demand_high;
  logic [CANDIDATES-1:0][HIGH_W:0] diff_demand_high_borrow;
  logic [CANDIDATES-1:0][HIGH_W-1:0] diff_supply_high;
  logic [CANDIDATES-1:0][HIGH_W-1:0] diff_supply_high_borrow;
  logic [CANDIDATES-1:0][DIST_W-1:0] diff_dist;
  logic [CANDIDATES-1:0][LEVEL_W-1:0] diff_level;
  logic diff_gap;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      diff_valid <= 1'b0;
    end else if (curve_valid || diff_valid) begin
      diff_valid <= curve_valid;
    end
  end

  // Bit LOW_W of each low difference is its borrow. The high halves are
  // formed here with and without that borrow (a + ~b is a - b - 1), so the
  // key stage only selects.
  always_ff @(posedge clk) begin
    if (curve_valid) begin
      for (int i = 0; i < CANDIDATES; i++) begin
        diff_demand[i] <= curve_demand[i];
        diff_supply[i] <= curve_supply[i];
        diff_excess_demand[i] <= {1'b0, curve_demand[i][LOW_W-1:0]} -
                                 {1'b0, curve_supply[i][LOW_W-1:0]};
        diff_excess_supply[i] <= {1'b0, curve_supply[i][LOW_W-1:0]} -
                                 {1'b0, curve_demand[i][LOW_W-1:0]};
        diff_demand_high[i] <= {1'b0, curve_demand[i][CUM_W-1:LOW_W]} -
                               {1'b0, curve_supply[i][CUM_W-1:LOW_W]};
        diff_demand_high_borrow[i] <= {1'b0, curve_demand[i][CUM_W-1:LOW_W]} +
                                      ~{1'b0, curve_supply[i][CUM_W-1:LOW_W]};
        diff_supply_high[i] <= curve_supply[i][CUM_W-1:LOW_W] - curve_demand[i][CUM_W-1:LOW_W];
        diff_supply_high_borrow[i] <= curve_supply[i][CUM_W-1:LOW_W] +
                                      ~curve_demand[i][CUM_W-1:LOW_W];
        diff_dist[i] <= curve_dist[i];
        diff_level[i] <= curve_level[i];
      end
      diff_gap <= curve_gap;
    end
  end

  // ==========================================================================
  // Stage 6: candidate keys
  // ==========================================================================

  logic key_valid;
  candidate_t key[CANDIDATES];
  candidate_t key_n[CANDIDATES];

  always_comb begin
    for (int i = 0; i < CANDIDATES; i++) begin
      logic [  HIGH_W:0] excess_demand_high;
      logic [HIGH_W-1:0] excess_supply_high;
      excess_demand_high = diff_excess_demand[i][LOW_W] ? diff_demand_high_borrow[i] :
          diff_demand_high[i];
      excess_supply_high = diff_excess_supply[i][LOW_W] ? diff_supply_high_borrow[i] :
          diff_supply_high[i];
      if (!excess_demand_high[HIGH_W]) begin
        key_n[i].volume  = diff_supply[i];
        key_n[i].balance = ~{excess_demand_high[HIGH_W-1:0], diff_excess_demand[i][LOW_W-1:0]};
        key_n[i].surplus = 1'b0;
      end else begin
        key_n[i].volume  = diff_demand[i];
        key_n[i].balance = ~{excess_supply_high, diff_excess_supply[i][LOW_W-1:0]};
        key_n[i].surplus = 1'b1;
      end
      key_n[i].nearness = ~diff_dist[i];
      key_n[i].lowness  = ~diff_level[i];
    end
    if (!diff_gap) begin
      key_n[GAP] = '0;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      key_valid <= 1'b0;
    end else if (diff_valid || key_valid) begin
      key_valid <= diff_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (diff_valid) begin
      key <= key_n;
    end
  end

  // ==========================================================================
  // Stages 7 to 14: best candidate, result
  // ==========================================================================

  candidate_t winner;
  logic final_compare;
  logic [DIST_W-1:0] unused_nearness;

  assign final_compare = (state == S_DRAIN) && (wait_count == '0);

  hsm_auction_select #(
      .KEY_W(KEY_W)
  ) u_select (
      .clk      (clk),
      .rst_n    (rst_n),
      .clear    (begin_uncross),
      .key_valid(key_valid),
      .key      (key),
      .finish   (final_compare),
      .winner   (winner)
  );

  assign unused_nearness = winner.nearness;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      crossed      <= 1'b0;
      price_level  <= '0;
      volume       <= '0;
      imbalance    <= '0;
      surplus_side <= 1'b0;
    end else if (state == S_FINAL) begin
      crossed      <= (winner.volume != '0);
      price_level  <= (winner.volume != '0) ? ~winner.lowness : '0;
      volume       <= winner.volume;
      imbalance    <= (winner.volume != '0) ? ~winner.balance : '0;
      surplus_side <= (winner.volume != '0) && winner.surplus;
    end
  end

endmodule
