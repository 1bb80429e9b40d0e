// ============================================================================
// hsm_implied_config.sv : relation writes and slot allocation
// ============================================================================

// A relation write walks its spread, front and back, two cycles each. The
// first cycle looks up the slot that already holds the member, the lowest
// free slot and the used slots on either side of its instrument number. The
// second takes the slot and moves the ranks. The links are written in the
// seventh cycle, so the write ends in time for the next one 8 cycles later.
// A removal matches its links in one cycle, frees them in the next and
// moves the ranks in the third. The rank of a used slot is the position of
// its instrument number among the used slots, which orders the tops step.
module hsm_implied_config
  import hsm_pkg::*;
#(
    parameter int LANE_INSTRUMENTS = 256,
    parameter int SLOTS            = RELATION_SLOTS,
    parameter int SLOT_INDEX_W     = RELATION_SLOT_W
) (
    input  logic                               clk,
    input  logic                               rst_n,
    input  logic                               cfg_relation,
    input  relation_cfg_t                      cfg_rel,
    input  logic                               slot_used        [SLOTS],
    input  logic          [ LOCAL_INSTR_W-1:0] slot_local       [SLOTS],
    input  logic          [       INSTR_W-1:0] slot_instrument  [SLOTS],
    input  logic          [         SLOTS-1:0] slot_free,
    output relation_cfg_t                      rel,
    output logic                               cfg_idle,
    output logic                               cfg_link,
    output logic                               cfg_match,
    output logic                               cfg_remove,
    output logic          [  SLOT_INDEX_W-1:0] member_slot      [    3],
    output logic          [         SLOTS-1:0] member_hot       [    3],
    output logic          [         SLOTS-1:0] spread_below,
    output logic          [ LOCAL_INSTR_W-1:0] member_local,
    output logic          [       INSTR_W-1:0] member_instrument,
    output logic          [         SLOTS-1:0] slot_init,
    output logic          [  SLOT_INDEX_W-1:0] rank             [SLOTS],
    output logic          [MAX_LANE_INSTR-1:0] related
);

  localparam logic [1:0] MEMBER_SPREAD = 2'd0;
  localparam logic [1:0] MEMBER_FRONT = 2'd1;
  localparam logic [1:0] MEMBER_BACK = 2'd2;

  typedef enum logic [2:0] {
    CFG_IDLE,
    CFG_FIND,
    CFG_PLACE,
    CFG_LINK,
    CFG_MATCH,
    CFG_REMOVE,
    CFG_RANK
  } cfg_state_e;

  cfg_state_e                    state;
  cfg_state_e                    state_next;
  logic       [             1:0] member;
  logic       [             1:0] member_next;
  logic       [       SLOTS-1:0] member_hit;
  logic                          member_found;
  logic       [SLOT_INDEX_W-1:0] member_index;
  logic       [       SLOTS-1:0] free_mask;
  logic       [SLOT_INDEX_W-1:0] free_index;
  logic                          found_q;
  logic       [SLOT_INDEX_W-1:0] found_index_q;
  logic       [SLOT_INDEX_W-1:0] free_index_q;
  logic       [       SLOTS-1:0] init_q;
  logic       [       SLOTS-1:0] below_q;
  logic       [       SLOTS-1:0] above_q;

  // ==========================================================================
  // Sequence
  // ==========================================================================

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      state <= CFG_IDLE;
    end else if (state != state_next) begin
      state <= state_next;
    end
  end

  always_ff @(posedge clk) begin
    if (cfg_relation) begin
      rel <= cfg_rel;
    end
  end

  always_comb begin
    state_next  = state;
    member_next = member;
    case (state)
      CFG_IDLE: begin
        if (cfg_relation) begin
          state_next  = cfg_rel.add ? CFG_FIND : CFG_MATCH;
          member_next = MEMBER_SPREAD;
        end
      end
      CFG_FIND:   state_next = CFG_PLACE;
      CFG_PLACE: begin
        if (member == MEMBER_BACK) begin
          state_next = CFG_LINK;
        end else begin
          state_next  = CFG_FIND;
          member_next = member + 2'd1;
        end
      end
      CFG_MATCH:  state_next = CFG_REMOVE;
      CFG_REMOVE: state_next = CFG_RANK;
      default:    state_next = CFG_IDLE;
    endcase
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      member <= MEMBER_SPREAD;
    end else if (member != member_next) begin
      member <= member_next;
    end
  end

  assign cfg_idle   = state == CFG_IDLE;
  assign cfg_link   = state == CFG_LINK;
  assign cfg_match  = state == CFG_MATCH;
  assign cfg_remove = state == CFG_REMOVE;

  // ==========================================================================
  // Slot of each member
  // ==========================================================================

  always_comb begin
    case (member)
      MEMBER_FRONT: begin
        member_local      = rel.front_local;
        member_instrument = rel.front;
      end
      MEMBER_BACK: begin
        member_local      = rel.back_local;
        member_instrument = rel.back;
      end
      default: begin
        member_local      = rel.spread_local;
        member_instrument = rel.spread;
      end
    endcase
  end

  for (genvar s = 0; s < SLOTS; s++) begin : g_hit
    assign member_hit[s] = slot_used[s] && (slot_local[s] == member_local);
    assign free_mask[s]  = !slot_used[s];
  end

  hsm_lane_find #(
      .WIDTH  (SLOTS),
      .HIGHEST(1'b0)
  ) u_member_find (
      .bits (member_hit),
      .found(member_found),
      .index(member_index)
  );

  // The register block refuses a spread that would need a 65th slot, so a
  // free slot is always found and the flag is not needed
  /* verilator lint_off PINCONNECTEMPTY */
  hsm_lane_find #(
      .WIDTH  (SLOTS),
      .HIGHEST(1'b0)
  ) u_free_find (
      .bits (free_mask),
      .found(),
      .index(free_index)
  );
  /* verilator lint_on PINCONNECTEMPTY */

  always_ff @(posedge clk) begin
    if (state == CFG_FIND) begin
      found_q       <= member_found;
      found_index_q <= member_index;
      free_index_q  <= free_index;
      for (int s = 0; s < SLOTS; s++) begin
        init_q[s]  <= !member_found && (free_index == SLOT_INDEX_W'(s));
        below_q[s] <= slot_used[s] && (slot_instrument[s] < member_instrument);
        above_q[s] <= slot_used[s] && (slot_instrument[s] > member_instrument);
      end
    end
  end

  // Used slots below the new spread, which order its ties with a relation
  // that a leg already holds
  always_ff @(posedge clk) begin
    if ((state == CFG_FIND) && (member == MEMBER_SPREAD)) begin
      for (int s = 0; s < SLOTS; s++) begin
        spread_below[s] <= slot_used[s] && (slot_instrument[s] < member_instrument);
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int m = 0; m < 3; m++) begin
      if ((state == CFG_PLACE) && (member == 2'(m))) begin
        member_slot[m] <= found_q ? found_index_q : free_index_q;
        for (int s = 0; s < SLOTS; s++) begin
          member_hot[m][s] <= found_q ? (found_index_q == SLOT_INDEX_W'(s)) : init_q[s];
        end
      end
    end
  end

  for (genvar s = 0; s < SLOTS; s++) begin : g_init
    assign slot_init[s] = (state == CFG_PLACE) && init_q[s];
  end

  // ==========================================================================
  // Ranks
  // ==========================================================================

  // A new slot counts the used slots below its number, and the slots above
  // move up by one. A removal frees up to three slots in one cycle, so each
  // remaining slot moves down by the freed members below it in the next.
  logic                  allocate;
  logic [SLOT_INDEX_W:0] below_count;
  logic [   INSTR_W-1:0] removed      [3];
  logic [           2:0] member_freed;
  logic [           2:0] freed_q;

  assign allocate = (state == CFG_PLACE) && !found_q;

  always_comb begin
    below_count = '0;
    for (int s = 0; s < SLOTS; s++) begin
      below_count = below_count + (SLOT_INDEX_W + 1)'(below_q[s]);
    end
  end

  assign removed[MEMBER_SPREAD] = rel.spread;
  assign removed[MEMBER_FRONT]  = rel.front;
  assign removed[MEMBER_BACK]   = rel.back;

  always_comb begin
    member_freed = '0;
    for (int s = 0; s < SLOTS; s++) begin
      if (slot_free[s] && (slot_local[s] == rel.spread_local)) member_freed[MEMBER_SPREAD] = 1'b1;
      if (slot_free[s] && (slot_local[s] == rel.front_local)) member_freed[MEMBER_FRONT] = 1'b1;
      if (slot_free[s] && (slot_local[s] == rel.back_local)) member_freed[MEMBER_BACK] = 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (state == CFG_REMOVE) begin
      freed_q <= member_freed;
    end
  end

  for (genvar s = 0; s < SLOTS; s++) begin : g_rank
    logic [1:0] freed_below;

    always_comb begin
      freed_below = '0;
      for (int m = 0; m < 3; m++) begin
        freed_below = freed_below + 2'(freed_q[m] && (removed[m] < slot_instrument[s]));
      end
    end

    always_ff @(posedge clk) begin
      if (slot_init[s]) begin
        rank[s] <= below_count[SLOT_INDEX_W-1:0];
      end else if (allocate && above_q[s]) begin
        rank[s] <= rank[s] + 1'b1;
      end else if ((state == CFG_RANK) && slot_used[s] && (freed_below != '0)) begin
        rank[s] <= rank[s] - SLOT_INDEX_W'(freed_below);
      end
    end
  end

  // ==========================================================================
  // Related instruments
  // ==========================================================================

  // A freed slot always holds one of the three members, so the flags are
  // cleared by member rather than by a search of the freed slots
  logic [MAX_LANE_INSTR-1:0] related_next;
  logic [ LOCAL_INSTR_W-1:0] removed_local[3];

  assign removed_local[MEMBER_SPREAD] = rel.spread_local;
  assign removed_local[MEMBER_FRONT]  = rel.front_local;
  assign removed_local[MEMBER_BACK]   = rel.back_local;

  always_comb begin
    related_next = related;
    for (int m = 0; m < 3; m++) begin
      if (member_freed[m]) begin
        related_next[removed_local[m]] = 1'b0;
      end
    end
    if (slot_init != '0) begin
      related_next[member_local] = 1'b1;
    end
    for (int i = LANE_INSTRUMENTS; i < MAX_LANE_INSTR; i++) begin
      related_next[i] = 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      related <= '0;
    end else if (related != related_next) begin
      related <= related_next;
    end
  end

endmodule
