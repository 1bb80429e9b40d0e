// ============================================================================
// hsm_implied_look.sv : implied lookup and sweep candidate selects
// ============================================================================

// Both selects read registers only. The candidate lies on the side opposite
// the aggressor.
module hsm_implied_look
  import hsm_pkg::*;
  import hsm_lane_pkg::*;
#(
    parameter int SLOTS        = RELATION_SLOTS,
    parameter int SLOT_INDEX_W = RELATION_SLOT_W,
    parameter int LINKS        = 2
) (
    input  logic            [LOCAL_INSTR_W-1:0] look_instr,
    input  logic                                look_side,
    output logic                                look_valid,
    output logic            [      LEVEL_W-1:0] look_level,
    input  logic            [LOCAL_INSTR_W-1:0] cand_instr,
    input  logic                                cand_side,
    output logic                                cand_valid,
    output logic            [      LEVEL_W-1:0] cand_level,
    output implied_source_t                     cand_source    [    2],
    input  logic                                slot_used      [SLOTS],
    input  logic            [LOCAL_INSTR_W-1:0] slot_local     [SLOTS],
    input  logic            [      INSTR_W-1:0] slot_instrument[SLOTS],
    input  logic            [      PRICE_W-1:0] slot_base      [SLOTS],
    input  logic                                link_front     [SLOTS][LINKS],
    input  logic            [ SLOT_INDEX_W-1:0] link_a_slot    [SLOTS][LINKS],
    input  logic            [ SLOT_INDEX_W-1:0] link_b_slot    [SLOTS][LINKS],
    input  best_t                               copy_a         [SLOTS][LINKS][2],
    input  best_t                               copy_b         [SLOTS][LINKS][2],
    input  logic                                cand_valid_q   [SLOTS][    2],
    input  logic            [      LEVEL_W-1:0] cand_level_q   [SLOTS][    2],
    input  logic                                cand_link_q    [SLOTS][    2]
);

  logic  [       SLOTS-1:0] cand_hit;
  logic                     cand_front;
  logic  [SLOT_INDEX_W-1:0] cand_a_slot;
  logic  [SLOT_INDEX_W-1:0] cand_b_slot;
  best_t                    cand_a_best;
  best_t                    cand_b_best;

  // Slot of each instrument
  always_comb begin
    look_valid = 1'b0;
    look_level = '0;
    cand_valid = 1'b0;
    cand_level = '0;
    for (int s = 0; s < SLOTS; s++) begin
      if (slot_used[s] && (slot_local[s] == look_instr)) begin
        look_valid = look_valid | cand_valid_q[s][!look_side];
        look_level = look_level | cand_level_q[s][!look_side];
      end
      cand_hit[s] = slot_used[s] && (slot_local[s] == cand_instr);
      if (cand_hit[s]) begin
        cand_valid = cand_valid | cand_valid_q[s][!cand_side];
        cand_level = cand_level | cand_level_q[s][!cand_side];
      end
    end
  end

  // Sources of the chosen link
  always_comb begin
    cand_front  = 1'b0;
    cand_a_slot = '0;
    cand_b_slot = '0;
    cand_a_best = '0;
    cand_b_best = '0;
    for (int s = 0; s < SLOTS; s++) begin
      logic link;
      link = cand_link_q[s][!cand_side];
      if (cand_hit[s]) begin
        cand_front  = cand_front | link_front[s][link];
        cand_a_slot = cand_a_slot | link_a_slot[s][link];
        cand_b_slot = cand_b_slot | link_b_slot[s][link];
        cand_a_best = cand_a_best | copy_a[s][link][!cand_side];
        cand_b_best = cand_b_best | copy_b[s][link][link_front[s][link]?!cand_side : cand_side];
      end
    end
  end

  always_comb begin
    cand_source[0] = '{
        instr: slot_local[cand_a_slot],
        side: !cand_side,
        level: cand_a_best.level,
        instrument: slot_instrument[cand_a_slot],
        base: slot_base[cand_a_slot]
    };
    cand_source[1] = '{
        instr: slot_local[cand_b_slot],
        side: cand_front ? !cand_side : cand_side,
        level: cand_b_best.level,
        instrument: slot_instrument[cand_b_slot],
        base: slot_base[cand_b_slot]
    };
  end

endmodule
