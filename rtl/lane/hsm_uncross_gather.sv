// ============================================================================
// hsm_uncross_gather.sv : level totals of one instrument for the price search
// ============================================================================

module hsm_uncross_gather
  import hsm_pkg::*;
  import hsm_lane_pkg::*;
#(
    parameter int TOTAL_SUM_W = TOTAL_W + 1
) (
    input  logic                                       clk,
    input  logic                                       rst_n,
    // Occupancy rows, offer row first
    input  logic                                       offer_load,
    input  logic                                       bid_load,
    input  logic   [  NUM_LEVELS-1:0]                  row_bits,
    // Quad read of the level banks
    output logic                                       read,
    output logic   [             3:0]                  read_mask,
    output logic                                       read_side,
    output logic   [QUAD_INDEX_W-1:0]                  read_quad,
    input  level_t                                     entries   [4],
    // Quad stream to the price search
    output logic                                       quad_valid,
    output logic                                       quad_side,
    output logic   [QUAD_INDEX_W-1:0]                  quad_index,
    output logic   [             3:0][TOTAL_SUM_W-1:0] quad_total,
    output logic                                       side_end,
    input  logic                                       quad_ready,
    output logic                                       idle
);

  localparam int QUADS = NUM_LEVELS / 4;
  localparam int FIFO_DEPTH = 8;
  localparam int COUNT_W = $clog2(FIFO_DEPTH + 1);
  localparam int LOW_W = 11;
  localparam int HIGH_W = TOTAL_W - LOW_W;

  typedef enum logic [1:0] {
    P_IDLE,
    P_OFFER,
    P_BID
  } pass_e;

  typedef struct packed {
    logic                    last;
    logic                    side;
    logic [QUAD_INDEX_W-1:0] quad;
    logic [TOTAL_SUM_W-1:0]  total_3;
    logic [TOTAL_SUM_W-1:0]  total_2;
    logic [TOTAL_SUM_W-1:0]  total_1;
    logic [TOTAL_SUM_W-1:0]  total_0;
  } token_t;

  localparam int TOKEN_W = $bits(token_t);

  // ==========================================================================
  // Rows and pending quads
  // ==========================================================================

  pass_e pass, pass_n;
  logic [NUM_LEVELS-1:0] offer_row;
  logic [NUM_LEVELS-1:0] bid_row;
  logic [QUADS-1:0] pending, pending_n;
  logic [QUADS-1:0] any_quads;
  logic [QUADS-1:0] offer_quads;
  logic [QUADS-1:0] bid_quads;

  always_comb begin
    for (int q = 0; q < QUADS; q++) begin
      offer_quads[q] = |offer_row[4*q+:4];
      bid_quads[q]   = |row_bits[4*q+:4];
    end
  end

  always_ff @(posedge clk) begin
    if (offer_load) begin
      offer_row <= row_bits;
    end
  end

  always_ff @(posedge clk) begin
    if (bid_load) begin
      bid_row   <= row_bits;
      any_quads <= offer_quads | bid_quads;
    end
  end

  logic                    low_found;
  logic [QUAD_INDEX_W-1:0] low_quad;
  logic                    high_found;
  logic [QUAD_INDEX_W-1:0] high_quad;

  hsm_lane_find #(
      .WIDTH  (QUADS),
      .HIGHEST(1'b0)
  ) u_low (
      .bits (pending),
      .found(low_found),
      .index(low_quad)
  );

  hsm_lane_find #(
      .WIDTH  (QUADS),
      .HIGHEST(1'b1)
  ) u_high (
      .bits (pending),
      .found(high_found),
      .index(high_quad)
  );

  // ==========================================================================
  // Pick, read, capture and sum stages
  // ==========================================================================

  logic                      pick_valid;
  logic                      pick_last;
  logic                      pick_side;
  logic   [QUAD_INDEX_W-1:0] pick_quad;
  logic   [             3:0] pick_mask;
  logic                      pick;
  logic                      pick_last_n;
  logic   [QUAD_INDEX_W-1:0] pick_quad_n;
  logic   [             3:0] pick_mask_n;

  logic                      data_valid;
  logic                      data_last;
  logic                      data_side;
  logic   [QUAD_INDEX_W-1:0] data_quad;
  logic   [             3:0] data_mask;

  logic                      sum_valid;
  logic                      sum_last;
  logic                      sum_side;
  logic   [QUAD_INDEX_W-1:0] sum_quad;
  logic   [         LOW_W:0] sum_low     [4];
  logic   [      HIGH_W-1:0] sum_visible [4];
  logic   [      HIGH_W-1:0] sum_hidden  [4];

  logic                      fifo_ready;
  logic   [     COUNT_W-1:0] fifo_count;
  logic                      credit;
  token_t                    sum_token;
  token_t                    out_token;
  logic                      out_valid;

  // Every token in flight has a FIFO entry kept for it, because the RAM data
  // is valid for one cycle only and the stages never stall
  assign credit = (fifo_count + COUNT_W'(pick_valid) + COUNT_W'(data_valid) +
                   COUNT_W'(sum_valid)) < COUNT_W'(FIFO_DEPTH);

  always_comb begin
    pass_n      = pass;
    pending_n   = pending;
    pick        = 1'b0;
    pick_last_n = 1'b0;
    pick_quad_n = low_quad;
    pick_mask_n = '0;

    if (bid_load) begin
      pass_n    = P_OFFER;
      pending_n = offer_quads;
    end else if (credit) begin
      case (pass)
        P_OFFER: begin
          pick = 1'b1;
          if (low_found) begin
            pick_quad_n = low_quad;
            pick_mask_n = offer_row[4*low_quad+:4];
            pending_n[low_quad] = 1'b0;
          end else begin
            pick_last_n = 1'b1;
            pass_n      = P_BID;
            pending_n   = any_quads;
          end
        end
        P_BID: begin
          pick = 1'b1;
          if (high_found) begin
            pick_quad_n = high_quad;
            pick_mask_n = bid_row[4*high_quad+:4];
            pending_n[high_quad] = 1'b0;
          end else begin
            pick_last_n = 1'b1;
            pass_n      = P_IDLE;
          end
        end
        default: begin
        end
      endcase
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      pass       <= P_IDLE;
      pick_valid <= 1'b0;
      data_valid <= 1'b0;
      sum_valid  <= 1'b0;
    end else begin
      if (pass != pass_n) begin
        pass <= pass_n;
      end
      if (pick_valid != pick) begin
        pick_valid <= pick;
      end
      if (data_valid != pick_valid) begin
        data_valid <= pick_valid;
      end
      if (sum_valid != data_valid) begin
        sum_valid <= data_valid;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (bid_load || pick) begin
      pending <= pending_n;
    end
  end

  always_ff @(posedge clk) begin
    if (pick) begin
      pick_last <= pick_last_n;
      pick_side <= pass == P_OFFER;
      pick_quad <= pick_quad_n;
      pick_mask <= pick_mask_n;
    end
  end

  // Read from the pick register, so the bank address comes from a flop
  assign read      = pick_valid && !pick_last && (pick_mask != '0);
  assign read_mask = pick_mask;
  assign read_side = pick_side;
  assign read_quad = pick_quad;

  always_ff @(posedge clk) begin
    if (pick_valid) begin
      data_last <= pick_last;
      data_side <= pick_side;
      data_quad <= pick_quad;
      data_mask <= pick_mask;
    end
  end

  // The level total is added in two parts. The low 11 bits are added in the
  // capture cycle, behind the RAM and the merge, and their carry goes into
  // the upper part in the sum cycle, because one full-width add does not
  // fit the sum cycle beside the FIFO write.
  always_ff @(posedge clk) begin
    if (data_valid) begin
      sum_last <= data_last;
      sum_side <= data_side;
      sum_quad <= data_quad;
      for (int b = 0; b < 4; b++) begin
        sum_low[b] <= data_mask[b] ? (LOW_W + 1)'(entries[b].visible[LOW_W-1:0]) +
            (LOW_W + 1)'(entries[b].hidden[LOW_W-1:0]) : '0;
        sum_visible[b] <= data_mask[b] ? entries[b].visible[TOTAL_W-1:LOW_W] : '0;
        sum_hidden[b] <= data_mask[b] ? entries[b].hidden[TOTAL_W-1:LOW_W] : '0;
      end
    end
  end

  logic [TOTAL_SUM_W-1:0] sum_total[4];

  always_comb begin
    for (int b = 0; b < 4; b++) begin
      sum_total[b] = {
        (TOTAL_SUM_W - LOW_W)'(sum_visible[b]) + (TOTAL_SUM_W - LOW_W)'(sum_hidden[b]) +
            (TOTAL_SUM_W - LOW_W)'(sum_low[b][LOW_W]),
        sum_low[b][LOW_W-1:0]
      };
    end
  end

  always_comb begin
    sum_token         = '0;
    sum_token.last    = sum_last;
    sum_token.side    = sum_side;
    sum_token.quad    = sum_quad;
    sum_token.total_0 = sum_total[0];
    sum_token.total_1 = sum_total[1];
    sum_token.total_2 = sum_total[2];
    sum_token.total_3 = sum_total[3];
  end

  // ==========================================================================
  // Quad FIFO
  // ==========================================================================

  hsm_fifo_flop #(
      .WIDTH(TOKEN_W),
      .DEPTH(FIFO_DEPTH)
  ) u_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (sum_valid),
      .in_ready (fifo_ready),
      .in_data  (sum_token),
      .out_valid(out_valid),
      .out_ready(quad_ready),
      .out_data (out_token),
      .count    (fifo_count)
  );

  assign quad_valid    = out_valid && !out_token.last;
  assign side_end      = out_valid && out_token.last;
  assign quad_side     = out_token.side;
  assign quad_index    = out_token.quad;
  assign quad_total[0] = out_token.total_0;
  assign quad_total[1] = out_token.total_1;
  assign quad_total[2] = out_token.total_2;
  assign quad_total[3] = out_token.total_3;

  assign idle          = (pass == P_IDLE) && !pick_valid && !data_valid && !sum_valid && !out_valid;

endmodule
