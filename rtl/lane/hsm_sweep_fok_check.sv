// ============================================================================
// hsm_sweep_fok_check.sv : FOK pre-check steps of the sweep
// ============================================================================

module hsm_sweep_fok_check
  import hsm_pkg::*;
  import hsm_lane_pkg::*;
(
    input  logic                               clk,
    input  logic                               rst_n,
    input  logic                               start_load,
    input  logic                               idle,
    input  logic                               done,
    input  logic                 [LEVEL_W-1:0] cur_level,
    input  logic                 [ SLOT_W-1:0] cur_slot,
    // Only the links, firm and quantities of the record are read
    /* verilator lint_off UNUSEDSIGNAL */
    input  record_t                            rec,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                 [  QTY_W-1:0] remaining,
    output logic                               level_read,
    output logic                 [LEVEL_W-1:0] read_level,
    output logic                               row_read,
    output logic                               record_read,
    output logic                 [ SLOT_W-1:0] read_slot,
    output logic                               level_data,
    output logic                               record_load,
    output logic                               slot_next,
    output logic                               level_next,
    output logic                               pass,
    output logic                               refuse,
           hsm_sweep_if.sweep                  sweep,
           hsm_ladder_if.matcher               ladder,
           hsm_ladder_if.matcher               requests
);

  // ==========================================================================
  // States
  // ==========================================================================

  typedef enum logic [3:0] {
    S_IDLE,
    S_ROW,
    S_RANGE,
    S_SCAN,
    S_LEVEL,
    S_LEVEL_DATA,
    S_RECORD,
    S_WALK,
    S_CHECK,
    S_FIND,
    S_RESULT,
    S_PASS
  } state_e;

  state_e state, state_n;
  logic               refused;
  logic               result_refused;

  // ==========================================================================
  // Sums
  // ==========================================================================

  logic [        3:0] pick_valid;
  logic [LEVEL_W-1:0] pick_level     [4];
  logic               scan_step;
  logic               level_end;
  logic               stage_empty;
  logic               covered;
  logic               cover_met;
  logic               sum_met;
  logic               same_firm;

  hsm_sweep_fok u_fok (
      .clk         (clk),
      .rst_n       (rst_n),
      .start_load  (start_load),
      .idle        (idle),
      .row_read    (state == S_ROW),
      .range_load  (state == S_RANGE),
      .scan        (state == S_SCAN),
      .scan_step   (scan_step),
      .level_start (state == S_LEVEL),
      .walk        (state == S_WALK),
      .check       (state == S_CHECK),
      .level_end   (level_end),
      .side        (sweep.side),
      .first_level (sweep.first_level),
      .limit       (sweep.limit),
      .row_bits    (ladder.row_bits),
      .quad_entries(ladder.quad_entries),
      .stp         (sweep.stp),
      .firm        (sweep.firm),
      .rec_firm    (rec.firm),
      .rec_open    (rec.open),
      .rec_visible (rec.visible),
      .remaining   (remaining),
      .pick_valid  (pick_valid),
      .pick_level  (pick_level),
      .stage_empty (stage_empty),
      .covered     (covered),
      .cover_met   (cover_met),
      .sum_met     (sum_met),
      .same_firm   (same_firm)
  );

  // ==========================================================================
  // Steps
  // ==========================================================================

  assign level_data  = state == S_LEVEL_DATA;
  assign record_load = state == S_RECORD;

  always_comb begin
    state_n             = state;
    level_read          = 1'b0;
    read_level          = cur_level;
    row_read            = 1'b0;
    record_read         = 1'b0;
    read_slot           = cur_slot;
    slot_next           = 1'b0;
    level_next          = 1'b0;
    pass                = 1'b0;
    refuse              = 1'b0;
    scan_step           = 1'b0;
    level_end           = 1'b0;

    requests.quad_read  = 1'b0;
    requests.quad_mask  = '0;
    requests.quad_level = '{default: '0};

    case (state)

      S_IDLE: begin
        if (idle && sweep.start && sweep.fok) begin
          state_n = (sweep.stp == STP_NONE) ? S_ROW : S_LEVEL;
        end
      end

      // Without self-trade prevention the level totals decide
      S_ROW: begin
        row_read = 1'b1;
        state_n  = S_RANGE;
      end

      S_RANGE: begin
        state_n = S_SCAN;
      end

      S_SCAN: begin
        if (covered) begin
          level_read = 1'b1;
          read_level = sweep.first_level;
          pass       = 1'b1;
          state_n    = S_IDLE;
        end else if ((pick_valid == '0) && stage_empty) begin
          refuse  = 1'b1;
          state_n = S_IDLE;
        end else begin
          if (pick_valid != '0) begin
            requests.quad_read = 1'b1;
            requests.quad_mask = pick_valid;
            for (int b = 0; b < 4; b++) begin
              requests.quad_level[b] = pick_level[b];
            end
          end
          scan_step = 1'b1;
        end
      end

      S_LEVEL: begin
        level_read = 1'b1;
        state_n    = S_LEVEL_DATA;
      end

      S_LEVEL_DATA: begin
        record_read = 1'b1;
        state_n     = S_RECORD;
      end

      S_RECORD: begin
        state_n = S_WALK;
      end

      // Except for cancel-resting the walk ends at the first same-firm
      // order
      S_WALK: begin
        state_n = S_CHECK;
      end

      // The next record is read before the sum is compared, so the read
      // enable waits for no adder; a pass leaves it unused
      S_CHECK: begin
        if (rec.next != cur_slot) begin
          record_read = 1'b1;
          read_slot   = rec.next;
        end
        if (cover_met) begin
          state_n = S_PASS;
        end else if (same_firm && (sweep.stp != STP_RESTING)) begin
          refuse  = 1'b1;
          state_n = S_IDLE;
        end else if (rec.next == cur_slot) begin
          level_end = sweep.stp != STP_RESTING;
          state_n   = S_FIND;
        end else begin
          slot_next = 1'b1;
          state_n   = S_RECORD;
        end
      end

      S_FIND: begin
        row_read = 1'b1;
        state_n  = S_RESULT;
      end

      S_RESULT: begin
        if (sum_met) begin
          state_n = S_PASS;
        end else if (ladder.row_found && reaches(
                sweep.side, sweep.limit, ladder.row_found_level
            )) begin
          level_next = 1'b1;
          state_n    = S_LEVEL;
        end else begin
          refuse  = 1'b1;
          state_n = S_IDLE;
        end
      end

      S_PASS: begin
        level_read = 1'b1;
        read_level = sweep.first_level;
        pass       = 1'b1;
        state_n    = S_IDLE;
      end

      default: begin
      end
    endcase
  end

  // ==========================================================================
  // Registers
  // ==========================================================================

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      state <= S_IDLE;
    end else if (state != state_n) begin
      state <= state_n;
    end
  end

  // Refusal, shown live while the sweep is done and held after it, as the
  // other results
  always_ff @(posedge clk) begin
    if (start_load || refuse) begin
      refused <= refuse;
    end
  end

  always_ff @(posedge clk) begin
    if (done) begin
      result_refused <= refused;
    end
  end

  assign sweep.refused = done ? refused : result_refused;

endmodule
