// ============================================================================
// hsm_router_table.sv : instrument table writes and relation rules
// ============================================================================

module hsm_router_table
  import hsm_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Window request
    input  logic                       req,
    input  logic                       write,
    input  logic         [INSTR_W-1:0] addr,
    input  logic                       wdata_configured,
    input  instr_entry_t               wdata_entry,
    output logic                       grant,
    output logic                       ack,
    output logic                       read_ack,
    output logic         [        3:0] status,
    output logic                       shown_configured,
    output logic         [        1:0] shown_phase,

    // Flags of every entry
    input logic [NUM_INSTRUMENTS-1:0]      configured,
    input logic [NUM_INSTRUMENTS-1:0][1:0] phase,
    input logic [NUM_INSTRUMENTS-1:0]      related,

    // Table RAM, phase field unused
    output logic                       ram_access,
    output logic                       ram_write,
    output logic         [INSTR_W-1:0] ram_addr,
    output instr_entry_t               ram_wdata,
    input  instr_entry_t               ram_rdata,

    // Flag write
    output logic               flag_write,
    output logic [INSTR_W-1:0] flag_addr,
    output logic               flag_configured,
    output logic [        1:0] flag_phase,
    output logic [ LANE_W-1:0] flag_lane,
    output logic               flag_related,

    // Lane copies
    output logic                              copy_write,
    output logic          [       LANE_W-1:0] copy_lane,
    output logic          [LOCAL_INSTR_W-1:0] copy_local,
    output logic          [      PRICE_W-1:0] copy_base,
    output logic                              relation_write,
    output logic          [       LANE_W-1:0] relation_lane,
    output relation_cfg_t                     relation
);

  // ==========================================================================
  // Types and declarations
  // ==========================================================================

  // A write of an entry in a relation, or of a new spread, reads the entry
  // and both legs, checks the rules, then writes the entry and the legs.
  // Every such write takes the whole sequence, refused or not, so its
  // length does not depend on the outcome.
  typedef enum logic [3:0] {
    TABLE_IDLE,
    TABLE_FIRST,
    TABLE_FRONT,
    TABLE_BACK,
    TABLE_LEGS,
    TABLE_CHECK,
    TABLE_ENTRY,
    TABLE_FRONT_WRITE,
    TABLE_BACK_WRITE,
    TABLE_DONE
  } table_state_e;

  localparam int COUNT_W = $clog2(RELATION_SLOTS + 1);
  localparam int DIFF_W = PRICE_W + 1;
  localparam int FULL_W = PRICE_W + 2;
  localparam logic signed [FULL_W-1:0] OFFSET_MAX = FULL_W'((1 << (REL_OFFSET_W - 1)) - 1);
  localparam logic signed [FULL_W-1:0] OFFSET_MIN = -FULL_W'(1 << (REL_OFFSET_W - 1));

  table_state_e                    state;
  logic                            shown_related;
  logic                            write_q;
  logic                            spread_write_q;
  logic                            fast;

  // Entry and legs as read
  instr_entry_t                    entry_q;
  logic                            entry_configured_q;
  logic         [             1:0] entry_phase_q;
  logic                            entry_related_q;
  logic         [     INSTR_W-1:0] front_index;
  logic         [     INSTR_W-1:0] back_index;
  logic         [     INSTR_W-1:0] front_index_q;
  logic         [     INSTR_W-1:0] back_index_q;
  instr_entry_t                    front_q;
  instr_entry_t                    back_q;
  logic                            front_configured_q;
  logic                            back_configured_q;
  logic         [             1:0] front_phase_q;
  logic         [             1:0] back_phase_q;

  // Rules
  logic                            removal_q;
  logic                            locked_q;
  logic                            legs_bad;
  logic                            legs_open;
  logic                            legs_full;
  logic                            same_legs;
  logic         [     COUNT_W-1:0] slots_used_q;
  logic         [             1:0] slots_new;
  logic         [             3:0] outcome;
  logic         [             3:0] status_q;
  logic                            accept_q;
  logic                            adding;
  logic                            removing;

  // Writes
  instr_entry_t                    entry_next;
  instr_entry_t                    front_next;
  instr_entry_t                    back_next;
  logic                            ram_read;
  logic         [     INSTR_W-1:0] read_addr;
  logic                            want_write;
  logic         [     INSTR_W-1:0] want_addr;
  instr_entry_t                    want_wdata;
  logic                            want_configured;
  logic         [             1:0] want_phase;
  logic         [      LANE_W-1:0] want_lane;
  logic                            write_pending_q;
  logic         [     INSTR_W-1:0] write_addr_q;
  instr_entry_t                    write_wdata_q;

  // Slots
  logic         [     COUNT_W-1:0] slot_count         [MAX_LANES];
  logic         [             1:0] slots_freed;
  logic         [      LANE_W-1:0] relation_lane_q;
  logic         [     COUNT_W-1:0] slot_change_q;

  // Offset
  logic signed  [      DIFF_W-1:0] diff_q;
  logic signed  [      FULL_W-1:0] full_q;
  logic         [     PRICE_W-1:0] spread_base_q;
  logic signed  [REL_OFFSET_W-1:0] offset_q;

  // ==========================================================================
  // Window flags
  // ==========================================================================

  // The flags of the window address are followed every cycle, not taken on
  // the grant, so the grant stays out of the 1,024-way selection. The
  // address holds while the request is up, so in the cycle after the grant
  // they show the entry as it was in the grant cycle, as the RAM word does.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      shown_configured <= 1'b0;
      shown_phase      <= PHASE_CLOSED;
      shown_related    <= 1'b0;
    end else begin
      if (configured[addr] != shown_configured) begin
        shown_configured <= configured[addr];
      end
      if (phase[addr] != shown_phase) begin
        shown_phase <= phase[addr];
      end
      if (related[addr] != shown_related) begin
        shown_related <= related[addr];
      end
    end
  end

  // ==========================================================================
  // Sequence
  // ==========================================================================

  assign grant = req && (state == TABLE_IDLE);

  // The request fields hold until the acknowledge, so the command and the
  // new spread test are taken at the grant, which keeps the window ports
  // off the acknowledge and the table writes
  always_ff @(posedge clk) begin
    if (grant) begin
      write_q        <= write;
      spread_write_q <= (wdata_entry.kind == KIND_SPREAD) && wdata_configured;
    end
  end

  // A write of an entry in no relation that makes no spread keeps the
  // release 1.0 timing, with the acknowledge in the cycle after the grant
  assign fast = !shown_related && !spread_write_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      state <= TABLE_IDLE;
    end else begin
      case (state)
        TABLE_IDLE:        if (grant) state <= TABLE_FIRST;
        TABLE_FIRST:       state <= (!write_q || fast) ? TABLE_IDLE : TABLE_FRONT;
        TABLE_FRONT:       state <= TABLE_BACK;
        TABLE_BACK:        state <= TABLE_LEGS;
        TABLE_LEGS:        state <= TABLE_CHECK;
        TABLE_CHECK:       state <= TABLE_ENTRY;
        TABLE_ENTRY:       state <= TABLE_FRONT_WRITE;
        TABLE_FRONT_WRITE: state <= TABLE_BACK_WRITE;
        TABLE_BACK_WRITE:  state <= TABLE_DONE;
        default:           state <= TABLE_IDLE;
      endcase
    end
  end

  assign ack      = ((state == TABLE_FIRST) && (!write_q || fast)) || (state == TABLE_DONE);
  assign read_ack = (state == TABLE_FIRST) && !write_q;
  assign status   = (state == TABLE_DONE) ? status_q : TBL_OK;

  // ==========================================================================
  // Entry and legs
  // ==========================================================================

  always_ff @(posedge clk) begin
    if ((state == TABLE_FIRST) && write_q && !fast) begin
      entry_q            <= ram_rdata;
      entry_configured_q <= shown_configured;
      entry_phase_q      <= shown_phase;
      entry_related_q    <= shown_related;
    end
  end

  // A spread in a relation names its legs in its links. A new spread takes
  // them from the write. An outright in a relation reads the spreads it
  // names, which its rules never use.
  assign front_index = entry_related_q ? entry_q.link0 : wdata_entry.link0;
  assign back_index  = entry_related_q ? entry_q.link1 : wdata_entry.link1;

  always_ff @(posedge clk) begin
    if (state == TABLE_FRONT) begin
      front_index_q <= front_index;
      back_index_q  <= back_index;
    end
  end

  always_ff @(posedge clk) begin
    if (state == TABLE_BACK) begin
      front_q            <= ram_rdata;
      front_configured_q <= configured[front_index_q];
      front_phase_q      <= phase[front_index_q];
    end
  end

  always_ff @(posedge clk) begin
    if (state == TABLE_LEGS) begin
      back_q            <= ram_rdata;
      back_configured_q <= configured[back_index_q];
      back_phase_q      <= phase[back_index_q];
    end
  end

  // ==========================================================================
  // Rules
  // ==========================================================================

  // Entry in a relation, compared a stage ahead of the leg checks
  always_ff @(posedge clk) begin
    if (state == TABLE_FRONT) begin
      removal_q <= (entry_q.kind == KIND_SPREAD) &&
          (!wdata_configured || (wdata_entry.kind == KIND_OUTRIGHT));
      locked_q <= (wdata_entry.lane != entry_q.lane) ||
          (wdata_entry.local_index != entry_q.local_index) ||
          (wdata_entry.base != entry_q.base) || (wdata_entry.kind != entry_q.kind) ||
          (wdata_configured != entry_configured_q) || (wdata_entry.phase != entry_phase_q) ||
          ((entry_q.kind == KIND_SPREAD) &&
           ((wdata_entry.link0 != entry_q.link0) || (wdata_entry.link1 != entry_q.link1)));
    end
  end

  // New spread
  assign legs_bad = (front_index_q == back_index_q) || (front_index_q == addr) ||
      (back_index_q == addr) || !front_configured_q || !back_configured_q ||
      (front_q.kind != KIND_OUTRIGHT) || (back_q.kind != KIND_OUTRIGHT) ||
      (front_q.lane != wdata_entry.lane) || (back_q.lane != wdata_entry.lane);

  assign legs_open = (front_phase_q == PHASE_OPEN) || (back_phase_q == PHASE_OPEN);
  assign legs_full = (front_q.link_valid == 2'b11) || (back_q.link_valid == 2'b11);

  assign same_legs =
      (front_q.link_valid[0] && back_q.link_valid[0] && (front_q.link0 == back_q.link0)) ||
      (front_q.link_valid[0] && back_q.link_valid[1] && (front_q.link0 == back_q.link1)) ||
      (front_q.link_valid[1] && back_q.link_valid[0] && (front_q.link1 == back_q.link0)) ||
      (front_q.link_valid[1] && back_q.link_valid[1] && (front_q.link1 == back_q.link1));

  // Slots in use on the spread's lane, and that lane, a stage ahead
  always_ff @(posedge clk) begin
    if (state == TABLE_FRONT) begin
      slots_used_q    <= slot_count[wdata_entry.lane];
      relation_lane_q <= entry_related_q ? entry_q.lane : wdata_entry.lane;
    end
  end

  assign slots_new = 2'(front_q.link_valid == '0) + 2'(back_q.link_valid == '0);

  always_comb begin
    outcome = TBL_OK;
    if (entry_related_q) begin
      if (removal_q) begin
        if ((entry_phase_q == PHASE_OPEN) || legs_open) begin
          outcome = TBL_OPEN;
        end
      end else if (locked_q) begin
        outcome = TBL_LOCKED;
      end
    end else if (legs_bad) begin
      outcome = TBL_LEGS;
    end else if ((wdata_entry.phase == PHASE_OPEN) || legs_open) begin
      outcome = TBL_OPEN;
    end else if (legs_full) begin
      outcome = TBL_LEG_FULL;
    end else if (same_legs) begin
      outcome = TBL_SAME_LEGS;
    end else if (32'(slots_used_q) + 32'(slots_new) + 32'd1 > 32'(RELATION_SLOTS)) begin
      outcome = TBL_SLOTS;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      status_q <= TBL_OK;
      accept_q <= 1'b0;
    end else if (state == TABLE_CHECK) begin
      status_q <= outcome;
      accept_q <= outcome == TBL_OK;
    end
  end

  assign adding   = accept_q && !entry_related_q;
  assign removing = accept_q && entry_related_q && removal_q;

  // ==========================================================================
  // Offset of the relation
  // ==========================================================================

  // Difference of two words through a prefix carry network. Synthesis of the
  // whole engine built a written '-' here as a ripple chain, which missed
  // the clock before repair.
  function automatic logic [FULL_W-1:0] prefix_difference(logic [FULL_W-1:0] first,
                                                          logic [FULL_W-1:0] second);
    logic [FULL_W-1:0] half_sum;
    logic [FULL_W-1:0] carry_out;
    logic [FULL_W-1:0] pass;

    half_sum     = first ^ ~second;
    carry_out    = first & ~second;
    carry_out[0] = carry_out[0] | half_sum[0];
    pass         = half_sum;
    for (int span = 1; span < FULL_W; span = 2 * span) begin
      carry_out = carry_out | (pass & (carry_out << span));
      pass      = pass & (pass << span);
    end
    return half_sum ^ {carry_out[FULL_W-2:0], 1'b1};
  endfunction

  // base(front) - base(back) - base(spread), exactly and then saturated, a
  // subtraction a stage
  always_ff @(posedge clk) begin
    if (state == TABLE_CHECK) begin
      diff_q <= DIFF_W'(prefix_difference(FULL_W'($signed(front_q.base)),
                                          FULL_W'($signed(back_q.base))));
    end
  end

  always_ff @(posedge clk) begin
    if (state == TABLE_FRONT) begin
      spread_base_q <= entry_related_q ? entry_q.base : wdata_entry.base;
    end
  end

  always_ff @(posedge clk) begin
    if (state == TABLE_ENTRY) begin
      full_q <= prefix_difference(FULL_W'(diff_q), FULL_W'($signed(spread_base_q)));
    end
  end

  always_ff @(posedge clk) begin
    if (state == TABLE_FRONT_WRITE) begin
      if (full_q > OFFSET_MAX) begin
        offset_q <= REL_OFFSET_W'(OFFSET_MAX);
      end else if (full_q < OFFSET_MIN) begin
        offset_q <= REL_OFFSET_W'(OFFSET_MIN);
      end else begin
        offset_q <= REL_OFFSET_W'(full_q);
      end
    end
  end

  // ==========================================================================
  // Written entries
  // ==========================================================================

  // An entry in no relation keeps no links. A new spread links its legs. A
  // write of an entry in a relation that is not a removal changes only the
  // reference price, so it keeps its links.
  always_comb begin
    entry_next = wdata_entry;
    entry_next.link_valid = '0;
    entry_next.link0 = '0;
    entry_next.link1 = '0;
    if (state != TABLE_FIRST) begin
      if (adding) begin
        entry_next.link_valid = 2'b11;
        entry_next.link0 = front_index_q;
        entry_next.link1 = back_index_q;
      end else if (!removing) begin
        entry_next.link_valid = entry_q.link_valid;
        entry_next.link0 = entry_q.link0;
        entry_next.link1 = entry_q.link1;
      end
    end
  end

  // A leg takes the spread in its first free link and drops it from the
  // link that names it
  function automatic instr_entry_t leg_next(instr_entry_t leg, logic add,
                                            logic [INSTR_W-1:0] spread);
    instr_entry_t next;
    next = leg;
    if (add) begin
      if (!leg.link_valid[0]) begin
        next.link_valid[0] = 1'b1;
        next.link0 = spread;
      end else begin
        next.link_valid[1] = 1'b1;
        next.link1 = spread;
      end
    end else begin
      if (leg.link_valid[0] && (leg.link0 == spread)) begin
        next.link_valid[0] = 1'b0;
        next.link0 = '0;
      end
      if (leg.link_valid[1] && (leg.link1 == spread)) begin
        next.link_valid[1] = 1'b0;
        next.link1 = '0;
      end
    end
    return next;
  endfunction

  assign front_next = leg_next(front_q, adding, addr);
  assign back_next  = leg_next(back_q, adding, addr);

  // ==========================================================================
  // RAM and flag writes
  // ==========================================================================

  // Writes are registered and made one cycle after they are decided, so the
  // row decode of the flags and the RAM enable start from flops. A write
  // decided in the acknowledge cycle of a write is made in the cycle after
  // it, before the register block can raise another request.
  always_comb begin
    want_write      = 1'b0;
    want_addr       = addr;
    want_wdata      = entry_next;
    want_configured = wdata_configured;
    want_phase      = wdata_entry.phase;
    want_lane       = wdata_entry.lane;
    case (state)
      TABLE_FIRST: want_write = write_q && fast;
      TABLE_ENTRY: want_write = accept_q;
      TABLE_FRONT_WRITE: begin
        want_write      = adding || removing;
        want_addr       = front_index_q;
        want_wdata      = front_next;
        want_configured = front_configured_q;
        want_phase      = front_phase_q;
        want_lane       = front_q.lane;
      end
      TABLE_BACK_WRITE: begin
        want_write      = adding || removing;
        want_addr       = back_index_q;
        want_wdata      = back_next;
        want_configured = back_configured_q;
        want_phase      = back_phase_q;
        want_lane       = back_q.lane;
      end
      default:     ;
    endcase
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      write_pending_q <= 1'b0;
    end else if (want_write || write_pending_q) begin
      write_pending_q <= want_write;
    end
  end

  always_ff @(posedge clk) begin
    if (want_write) begin
      write_addr_q    <= want_addr;
      write_wdata_q   <= want_wdata;
      flag_configured <= want_configured;
      flag_phase      <= want_phase;
      flag_lane       <= want_lane;
    end
  end

  // Reads of the entry and its legs
  always_comb begin
    ram_read  = 1'b0;
    read_addr = addr;
    case (state)
      TABLE_IDLE: ram_read = grant;
      TABLE_FRONT: begin
        ram_read  = 1'b1;
        read_addr = front_index;
      end
      TABLE_BACK: begin
        ram_read  = 1'b1;
        read_addr = back_index_q;
      end
      default: ;
    endcase
  end

  assign ram_access = ram_read || write_pending_q;
  assign ram_write = write_pending_q;
  assign ram_addr = write_pending_q ? write_addr_q : read_addr;
  assign ram_wdata = write_wdata_q;
  assign flag_write = write_pending_q;
  assign flag_addr = write_addr_q;
  assign flag_related = write_wdata_q.link_valid != '0;

  // The lane copy write is registered by the router
  assign copy_write = ((state == TABLE_FIRST) && write_q && fast) ||
      ((state == TABLE_ENTRY) && accept_q);
  assign copy_lane = wdata_entry.lane;
  assign copy_local = wdata_entry.local_index;
  assign copy_base = wdata_entry.base;

  // ==========================================================================
  // Relation slots and relation write
  // ==========================================================================

  // An added spread takes a slot and one for each leg that had no link, and
  // a removed one frees its own and those of legs left with no link
  assign slots_freed = 2'(front_next.link_valid == '0) + 2'(back_next.link_valid == '0);

  always_ff @(posedge clk) begin
    if (state == TABLE_ENTRY) begin
      slot_change_q <= adding ? COUNT_W'(slots_new) + COUNT_W'(1) :
          COUNT_W'(slots_freed) + COUNT_W'(1);
    end
  end

  for (genvar l = 0; l < MAX_LANES; l++) begin : g_slots
    always_ff @(posedge clk) begin
      if (!rst_n) begin
        slot_count[l] <= '0;
      end else if (relation_write && (relation_lane_q == LANE_W'(l))) begin
        slot_count[l] <= adding ? slot_count[l] + slot_change_q : slot_count[l] - slot_change_q;
      end
    end
  end

  assign relation_write = (state == TABLE_DONE) && (adding || removing);
  assign relation_lane  = relation_lane_q;

  always_comb begin
    relation              = '0;
    relation.add          = !entry_related_q;
    relation.spread_local = entry_related_q ? entry_q.local_index : wdata_entry.local_index;
    relation.front_local  = front_q.local_index;
    relation.back_local   = back_q.local_index;
    relation.spread       = addr;
    relation.front        = front_index_q;
    relation.back         = back_index_q;
    relation.spread_base  = spread_base_q;
    relation.front_base   = front_q.base;
    relation.back_base    = back_q.base;
    relation.offset       = offset_q;
  end

  logic unused_fields;
  assign unused_fields = ^{ram_rdata.phase, ram_rdata.ref_price, entry_q.ref_price,
                           entry_q.phase, front_q.ref_price, front_q.phase, back_q.ref_price,
                           back_q.phase, wdata_entry.link_valid};

endmodule
