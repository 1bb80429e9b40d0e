// ============================================================================
// hsm_router_walk.sv : all-instruments phase change walk
// ============================================================================

module hsm_router_walk
  import hsm_pkg::*;
(
    input  logic                          clk,
    input  logic                          rst_n,
    input  logic                          start,
    input  logic                          active,
    input  logic      [              1:0] new_phase,
    input  logic      [    SESSION_W-1:0] session,
    input  logic      [      INSTR_W-1:0] instrument,
    input  logic      [  CLIENT_ID_W-1:0] client_id,
    input  logic      [    MAX_LANES-1:0] lanes_on,
    input  logic                          all_free,
    input  logic                          table_grant,
    output logic      [      INSTR_W-1:0] index,
    output logic      [      INSTR_W-1:0] index_ahead,
    output logic                          index_advance,
    output logic                          index_restart,
    input  logic                          index_configured,
    input  logic      [              1:0] index_phase,
    input  logic                          index_related,
    output logic                          read,
    output logic                          wait_word,
    input  logic      [       LANE_W-1:0] rdata_lane,
    input  logic      [LOCAL_INSTR_W-1:0] rdata_local,
    input  logic      [      PRICE_W-1:0] rdata_base,
    input  logic      [      PRICE_W-1:0] rdata_ref,
    output logic                          load_direct,
    output logic                          load_lane,
    output logic      [       LANE_W-1:0] lane,
    output event_t                        evt,
    output lane_cmd_t                     cmd,
    output logic                          commit
);

  typedef enum logic [2:0] {
    WALK_DIRECT,
    WALK_DIRECT_LAST,
    WALK_LANE_READ,
    WALK_LANE_EVAL,
    WALK_LANE_END,
    WALK_COMMIT
  } walk_state_e;

  walk_state_e                 state;
  logic                        pending_phase;
  logic        [  INSTR_W-1:0] pending_instr;
  logic                        leave_seen;
  logic        [  INSTR_W-1:0] leave_instr;
  logic                        entering;
  logic                        candidate;
  logic                        index_last;
  logic                        pass_last;
  logic                        lane_scan;
  logic                        step;
  logic        [MAX_LANES-1:0] lanes_above;
  logic                        more_lanes;
  logic        [   LANE_W-1:0] next_lane;
  logic        [   LANE_W-1:0] first_lane;

  // The direct pass holds back one event, because only the end of the pass
  // tells which event is last. Lane passes read the RAM only for instruments
  // that enter OPEN, or that leave it and are in a relation.
  assign index_last = index == INSTR_W'(NUM_INSTRUMENTS - 1);
  assign entering   = new_phase == PHASE_OPEN;

  // A lane pass stops at the last instrument that the direct pass found it
  // must read, and is skipped when there is none. These are the same
  // instruments, as the table is written only while the engine is stopped.
  assign lane_scan  = entering ? pending_phase : leave_seen;
  assign pass_last  = index == (entering ? pending_instr : leave_instr);

  always_comb begin
    candidate = 1'b0;
    if (state == WALK_DIRECT) begin
      candidate = index_configured && (index_phase != new_phase);
    end else if (entering) begin
      candidate = index_configured && (index_phase != PHASE_OPEN);
    end else begin
      candidate = index_configured && (index_phase == PHASE_OPEN) && index_related;
    end
  end

  always_comb begin
    lanes_above = '0;
    for (int l = 0; l < MAX_LANES; l++) begin
      lanes_above[l] = lanes_on[l] && (LANE_W'(l) > lane);
    end
  end

  always_comb begin
    next_lane  = '0;
    first_lane = '0;
    for (int l = MAX_LANES - 1; l >= 0; l--) begin
      if (lanes_above[l]) begin
        next_lane = LANE_W'(l);
      end
      if (lanes_on[l]) begin
        first_lane = LANE_W'(l);
      end
    end
  end

  assign more_lanes = lanes_above != '0;

  always_comb begin
    evt            = '0;
    evt.instrument = instrument;
    evt.last       = state == WALK_DIRECT_LAST;
    if (pending_phase) begin
      evt.kind       = EVT_PHASE;
      evt.instrument = pending_instr;
      evt.phase      = new_phase;
    end else begin
      evt.kind      = EVT_CONTROL_ACK;
      evt.session   = session;
      evt.client_id = client_id;
    end
  end

  always_comb begin
    cmd = '0;
    cmd.op = CMD_END;
    cmd.last = 1'b1;
    if (state == WALK_LANE_EVAL) begin
      cmd.op          = entering ? CMD_UNCROSS : CMD_PHASE;
      cmd.last        = 1'b0;
      cmd.match       = entering;
      cmd.local_instr = rdata_local;
      cmd.instrument  = index;
      cmd.base        = rdata_base;
      cmd.ref_price   = entering ? rdata_ref : '0;
    end
  end

  always_comb begin
    load_direct = 1'b0;
    load_lane   = 1'b0;
    read        = 1'b0;
    step        = 1'b0;
    commit      = 1'b0;
    if (active) begin
      case (state)
        WALK_DIRECT: begin
          load_direct = candidate && all_free;
          step        = !candidate || all_free;
        end
        WALK_DIRECT_LAST: load_direct = all_free;
        WALK_LANE_READ: begin
          read = candidate && !table_grant;
          step = !candidate;
        end
        WALK_LANE_EVAL: begin
          if (rdata_lane == lane) begin
            load_lane = all_free;
            step      = all_free;
          end else begin
            step = 1'b1;
          end
        end
        WALK_LANE_END:    load_lane = all_free;
        WALK_COMMIT:      commit = 1'b1;
        default:          ;
      endcase
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      state <= WALK_DIRECT;
    end else if (start) begin
      state <= WALK_DIRECT;
    end else if (active) begin
      case (state)
        WALK_DIRECT: begin
          if (step && index_last) begin
            state <= WALK_DIRECT_LAST;
          end
        end
        WALK_DIRECT_LAST: begin
          if (load_direct) begin
            if (lanes_on == '0) begin
              state <= WALK_COMMIT;
            end else begin
              state <= lane_scan ? WALK_LANE_READ : WALK_LANE_END;
            end
          end
        end
        WALK_LANE_READ: begin
          if (read) begin
            state <= WALK_LANE_EVAL;
          end else if (step && pass_last) begin
            state <= WALK_LANE_END;
          end
        end
        WALK_LANE_EVAL: begin
          if (step) begin
            state <= pass_last ? WALK_LANE_END : WALK_LANE_READ;
          end
        end
        WALK_LANE_END: begin
          if (load_lane) begin
            if (!more_lanes) begin
              state <= WALK_COMMIT;
            end else begin
              state <= lane_scan ? WALK_LANE_READ : WALK_LANE_END;
            end
          end
        end
        default: ;
      endcase
    end
  end

  // The index plus one is kept in a register of its own, so the lookahead
  // selection in the router starts from a flop and not from an incrementer.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      index         <= '0;
      index_ahead   <= INSTR_W'(1);
      lane          <= '0;
      pending_phase <= 1'b0;
      pending_instr <= '0;
      leave_seen    <= 1'b0;
      leave_instr   <= '0;
    end else if (start) begin
      index         <= '0;
      index_ahead   <= INSTR_W'(1);
      pending_phase <= 1'b0;
      leave_seen    <= 1'b0;
    end else if (active) begin
      if (step) begin
        index       <= index_ahead;
        index_ahead <= index_ahead + 1'b1;
      end
      if ((state == WALK_DIRECT) && load_direct) begin
        pending_phase <= 1'b1;
        pending_instr <= index;
      end
      if ((state == WALK_DIRECT) && load_direct && (index_phase == PHASE_OPEN) && index_related) begin
        leave_seen  <= 1'b1;
        leave_instr <= index;
      end
      if ((state == WALK_DIRECT_LAST) && load_direct) begin
        lane        <= first_lane;
        index       <= '0;
        index_ahead <= INSTR_W'(1);
      end
      if ((state == WALK_LANE_END) && load_lane) begin
        lane        <= next_lane;
        index       <= '0;
        index_ahead <= INSTR_W'(1);
      end
    end
  end

  // The router keeps a copy of the RAM word while an evaluation waits
  assign wait_word = (state == WALK_LANE_EVAL) && !(active && step);

  // Index moves, for the lookups that the router prepares a cycle ahead
  assign index_advance = !start && active && step;
  assign index_restart = start || (active && (((state == WALK_DIRECT_LAST) && load_direct) ||
                                              ((state == WALK_LANE_END) && load_lane)));

endmodule
