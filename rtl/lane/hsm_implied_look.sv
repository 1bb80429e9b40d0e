// ============================================================================
// hsm_implied_look.sv : implied lookup and sweep candidate selects
// ============================================================================

// Both selects read registers only. The candidate lies on the side opposite
// the aggressor. Each link holds the numbers and bases of its own sources,
// so a source is one select by the instrument and no select by slot follows.
module hsm_implied_look
  import hsm_pkg::*;
  import hsm_lane_pkg::*;
#(
    parameter int SLOTS = RELATION_SLOTS,
    parameter int LINKS = 2
) (
    input  logic                                clk,
    input  logic                                rst_n,
    input  logic            [LOCAL_INSTR_W-1:0] look_instr,
    input  logic                                look_side,
    output logic                                look_valid,
    output logic            [      LEVEL_W-1:0] look_level,
    input  logic            [LOCAL_INSTR_W-1:0] cand_instr,
    input  logic                                cand_side,
    output logic                                cand_valid,
    output logic            [      LEVEL_W-1:0] cand_level,
    output implied_source_t                     cand_source      [    2],
    input  logic                                slot_used        [SLOTS],
    input  logic            [LOCAL_INSTR_W-1:0] slot_local       [SLOTS],
    input  logic                                link_front       [SLOTS][LINKS],
    input  logic            [LOCAL_INSTR_W-1:0] link_a_local     [SLOTS][LINKS],
    input  logic            [LOCAL_INSTR_W-1:0] link_b_local     [SLOTS][LINKS],
    input  logic            [      INSTR_W-1:0] link_a_instrument[SLOTS][LINKS],
    input  logic            [      INSTR_W-1:0] link_b_instrument[SLOTS][LINKS],
    input  logic            [      PRICE_W-1:0] link_a_base      [SLOTS][LINKS],
    input  logic            [      PRICE_W-1:0] link_b_base      [SLOTS][LINKS],
    input  best_t                               copy_a           [SLOTS][LINKS][2],
    input  best_t                               copy_b           [SLOTS][LINKS][2],
    input  logic                                cand_valid_q     [SLOTS][    2],
    input  logic            [      LEVEL_W-1:0] cand_level_q     [SLOTS][    2],
    input  logic                                cand_link_q      [SLOTS][    2]
);

  // ==========================================================================
  // Sources of each slot side
  // ==========================================================================

  // Indexed by the aggressor side, from registers alone
  implied_source_t source_a[SLOTS][2];
  implied_source_t source_b[SLOTS][2];

  for (genvar s = 0; s < SLOTS; s++) begin : g_source
    for (genvar d = 0; d < 2; d++) begin : g_side
      logic link;
      logic front;

      assign link = cand_link_q[s][1-d];
      assign front = link_front[s][link];

      assign source_a[s][d] = '{
              instr: link_a_local[s][link],
              side: 1'(1 - d),
              level: copy_a[s][link][1-d].level,
              instrument: link_a_instrument[s][link],
              base: link_a_base[s][link]
          };
      assign source_b[s][d] = '{
              instr: link_b_local[s][link],
              side: front ? 1'(1 - d) : 1'(d),
              level: front ? copy_b[s][link][1-d].level : copy_b[s][link][d].level,
              instrument: link_b_instrument[s][link],
              base: link_b_base[s][link]
          };
    end
  end

  // ==========================================================================
  // Crossing lookup
  // ==========================================================================

  always_comb begin
    look_valid = 1'b0;
    look_level = '0;
    for (int s = 0; s < SLOTS; s++) begin
      if (slot_used[s] && (slot_local[s] == look_instr)) begin
        look_valid = look_valid | cand_valid_q[s][!look_side];
        look_level = look_level | cand_level_q[s][!look_side];
      end
    end
  end

  // ==========================================================================
  // Sweep candidate
  // ==========================================================================

  logic            [  SLOTS-1:0] cand_match;
  logic            [  SLOTS-1:0] cand_match_n;
  logic                          side_valid   [2];
  logic            [LEVEL_W-1:0] side_level   [2];
  implied_source_t               side_source  [2] [2];

  // The slot of cand_instr is registered, so the candidate follows a new
  // cand_instr one cycle later and cand_side at once
  always_comb begin
    for (int s = 0; s < SLOTS; s++) begin
      cand_match_n[s] = slot_used[s] && (slot_local[s] == cand_instr);
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      cand_match <= '0;
    end else if (cand_match != cand_match_n) begin
      cand_match <= cand_match_n;
    end
  end

  // Both aggressor sides side by side, then cand_side picks one
  always_comb begin
    for (int d = 0; d < 2; d++) begin
      side_valid[d]     = 1'b0;
      side_level[d]     = '0;
      side_source[d][0] = '0;
      side_source[d][1] = '0;
      for (int s = 0; s < SLOTS; s++) begin
        if (cand_match[s]) begin
          side_valid[d]     = side_valid[d] | cand_valid_q[s][1-d];
          side_level[d]     = side_level[d] | cand_level_q[s][1-d];
          side_source[d][0] = side_source[d][0] | source_a[s][d];
          side_source[d][1] = side_source[d][1] | source_b[s][d];
        end
      end
    end
  end

  assign cand_valid     = side_valid[cand_side];
  assign cand_level     = side_level[cand_side];
  assign cand_source[0] = side_source[cand_side][0];
  assign cand_source[1] = side_source[cand_side][1];

endmodule
