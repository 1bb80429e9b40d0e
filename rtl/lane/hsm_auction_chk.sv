// ============================================================================
// hsm_auction_chk.sv : auction search handshakes and input order
// ============================================================================

module hsm_auction_chk #(
    parameter int QUAD_W        = 6,
    parameter int LEVEL_TOTAL_W = 33,
    parameter int LEVEL_W       = 8,
    parameter int CUM_W         = 41,
    parameter int TURN_CYCLES   = 2,
    parameter int RESULT_DELAY  = 16
) (
    input logic                                  clk,
    input logic                                  rst_n,
    input logic                                  start,
    input logic                                  busy,
    input logic                                  quad_valid,
    input logic                                  quad_side,
    input logic [ QUAD_W-1:0]                    quad_index,
    input logic [        3:0][LEVEL_TOTAL_W-1:0] quad_total,
    input logic                                  side_end,
    input logic                                  quad_ready,
    input logic                                  result_valid,
    input logic                                  crossed,
    input logic [LEVEL_W-1:0]                    price_level,
    input logic [  CUM_W-1:0]                    volume,
    input logic [  CUM_W-1:0]                    imbalance,
    input logic                                  surplus_side,
    input logic                                  final_step,
    input logic                                  drained
);

  localparam int QUADS = 1 << QUAD_W;

  // ==========================================================================
  // Pass tracking
  // ==========================================================================

  // ends counts the side_end pulses taken since start. It starts at 2, so a
  // quad before the first start is flagged too.
  logic [1:0] ends;
  logic open_uncross;
  logic seen;
  logic [QUAD_W-1:0] last_index;
  logic [QUADS-1:0] offer_seen;
  logic [QUADS-1:0] bid_seen;
  logic take_quad;
  logic take_end;

  assign take_quad = quad_valid && quad_ready;
  assign take_end  = side_end && quad_ready;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      ends         <= 2'd2;
      open_uncross <= 1'b0;
      seen         <= 1'b0;
      last_index   <= '0;
      offer_seen   <= '0;
      bid_seen     <= '0;
    end else begin
      if (start && !busy) begin
        ends         <= 2'd0;
        open_uncross <= 1'b1;
        seen         <= 1'b0;
        offer_seen   <= '0;
        bid_seen     <= '0;
      end else begin
        if (take_end) begin
          ends <= ends + 2'd1;
          seen <= 1'b0;
        end else if (take_quad) begin
          seen       <= 1'b1;
          last_index <= quad_index;
          if (ends == 2'd0) begin
            offer_seen[quad_index] <= 1'b1;
          end else begin
            bid_seen[quad_index] <= 1'b1;
          end
        end
        if (result_valid) begin
          open_uncross <= 1'b0;
        end
      end
    end
  end

  // ==========================================================================
  // Start, busy and result
  // ==========================================================================

  a_start_idle :
  assert property (@(posedge clk) disable iff (!rst_n) start |-> !busy)
  else $error("auction start while busy");

  a_busy_rise :
  assert property (@(posedge clk) disable iff (!rst_n) start && !busy |=> busy)
  else $error("auction busy did not rise after start");

  a_result_once :
  assert property (@(posedge clk) disable iff (!rst_n) result_valid |-> open_uncross && busy)
  else $error("auction result without a start");

  a_result_ends :
  assert property (@(posedge clk) disable iff (!rst_n) result_valid |=> !busy && !result_valid)
  else $error("auction busy after its result");

  a_busy_open :
  assert property (@(posedge clk) disable iff (!rst_n) busy |-> open_uncross)
  else $error("auction busy without a start");

  a_result_delay :
  assert property (@(posedge clk) disable iff (!rst_n)
    take_end && (ends == 2'd1) |=> !result_valid [* (RESULT_DELAY - 1)] ##1 result_valid)
  else $error("auction result not at its fixed delay after the last side_end");

  a_result_zero :
  assert property (@(posedge clk) disable iff (!rst_n) result_valid && !crossed |->
    (price_level == '0) && (volume == '0) && (imbalance == '0) && !surplus_side)
  else $error("auction result fields not zero without a cross");

  a_result_volume :
  assert property (@(posedge clk) disable iff (!rst_n) result_valid && crossed |-> volume != '0)
  else $error("auction cross with zero volume");

  // The reset clears the fields, so the first cycle after it is skipped
  a_result_hold :
  assert property (@(posedge clk) disable iff (!rst_n) $past(rst_n) && !result_valid |-> $stable(
      {crossed, price_level, volume, imbalance, surplus_side}
  ))
  else $error("auction result fields changed outside a result");

  a_drained :
  assert property (@(posedge clk) disable iff (!rst_n) final_step |-> drained)
  else $error("auction result formed before the last quad arrived");

  // ==========================================================================
  // Handshake
  // ==========================================================================

  a_ready_busy :
  assert property (@(posedge clk) disable iff (!rst_n) quad_ready |-> busy)
  else $error("auction quad_ready while idle");

  a_turn :
  assert property (@(posedge clk) disable iff (!rst_n)
    take_end && (ends == 2'd0) |=> !quad_ready [* TURN_CYCLES] ##1 quad_ready)
  else $error("auction bid window not at its fixed delay after the offer side_end");

  a_quad_hold :
  assert property (@(posedge clk) disable iff (!rst_n) quad_valid && !quad_ready |=>
    quad_valid && $stable(
      {quad_side, quad_index, quad_total}
  ))
  else $error("auction quad dropped or changed before it was taken");

  a_end_hold :
  assert property (@(posedge clk) disable iff (!rst_n) side_end && !quad_ready |=> side_end)
  else $error("auction side_end dropped before it was taken");

  a_end_alone :
  assert property (@(posedge clk) disable iff (!rst_n) !(quad_valid && side_end))
  else $error("auction quad_valid and side_end together");

  // ==========================================================================
  // Input order
  // ==========================================================================

  a_nothing_after_end :
  assert property (@(posedge clk) disable iff (!rst_n)
    (ends == 2'd2) && !start |-> !quad_valid && !side_end)
  else $error("auction quad or side_end outside the two passes");

  a_quad_side :
  assert property (@(posedge clk) disable iff (!rst_n) take_quad |-> quad_side == (ends == 2'd0))
  else $error("auction quad side does not match its pass");

  a_offer_ascending :
  assert property (@(posedge clk) disable iff (!rst_n)
    take_quad && (ends == 2'd0) && seen |-> quad_index > last_index)
  else $error("auction offer quads not in ascending order");

  a_bid_descending :
  assert property (@(posedge clk) disable iff (!rst_n)
    take_quad && (ends == 2'd1) && seen |-> quad_index < last_index)
  else $error("auction bid-pass quads not in descending order");

  a_offers_revisited :
  assert property (@(posedge clk) disable iff (!rst_n)
    take_end && (ends == 2'd1) |-> (offer_seen & ~bid_seen) == '0)
  else $error("auction offer quad missing from the bid pass");

endmodule
